// =============================================================================
// akb_ftq.v
// Fetch target queue
// =============================================================================

module akb_ftq #(
    parameter integer FTQ_DEPTH = 48
) (
    input wire clk,
    input wire rst_n,
    input wire ctl_ready,
    input wire ctl_two_hart,

    // Fetch request, lane l at field l
    output wire [ 1:0] fetch_valid_o,
    output wire        fetch_hart_o,
    output wire [11:0] fetch_ftq_idx_o,
    output wire [ 3:0] fetch_role_o,
    output wire [95:0] fetch_pc_o,
    output wire [ 7:0] fetch_end_o,
    output wire [ 1:0] fetch_cross_o,
    output wire [ 3:0] fetch_slot_valid_o,
    output wire [15:0] fetch_slot_offset_o,
    output wire [ 3:0] fetch_slot_taken_o,
    output wire [95:0] fetch_next_pc_o,
    input  wire [ 1:0] fetch_stall_i,

    // Decode redirect
    input wire        dec_valid_i,
    input wire        dec_hart_i,
    input wire [ 5:0] dec_ftq_idx_i,
    input wire [ 3:0] dec_offset_i,
    input wire        dec_kind_i,
    input wire [47:0] dec_next_pc_i,
    input wire        dec_call_i,
    input wire        dec_compressed_i,

    // Execute redirect
    input wire        exe_valid_i,
    input wire        exe_hart_i,
    input wire [ 5:0] exe_ftq_idx_i,
    input wire [ 3:0] exe_offset_i,
    input wire        exe_taken_i,
    input wire [47:0] exe_next_pc_i,
    input wire [ 2:0] exe_type_i,
    input wire        exe_compressed_i,

    // Retire, lane l at field l
    input wire [ 1:0] ret_valid_i,
    input wire        ret_hart_i,
    input wire [11:0] ret_ftq_idx_i,
    input wire [ 7:0] ret_outcome_i,

    // Commit bus, lane l at field l
    input wire [  1:0] pipe_cmt_valid,
    input wire         pipe_cmt_hart,
    input wire [  3:0] pipe_cmt_role,
    input wire [683:0] pipe_cmt_entry,

    // Queue state
    output wire [11:0] ftq_free,
    output wire [35:0] ftq_free_cmt_n,
    output wire [11:0] ftq_tail_idx,
    output wire [11:0] ftq_head_idx,
    output wire        ftq_nonblank,
    output wire        ftq_empty,

    // Redirect, hart h at field h
    output wire [ 1:0] ftq_rd_valid_rd,
    output wire [ 1:0] ftq_rd_all_rd,
    output wire [ 1:0] ftq_rd_exe_rd,
    output wire [11:0] ftq_rd_idx_rd,
    output wire [ 7:0] ftq_rd_off_rd,
    output wire [ 1:0] ftq_rd_taken_rd,
    output wire [ 5:0] ftq_rd_type_rd,
    output wire [93:0] ftq_rd_next_pc_rd,
    output wire [ 1:0] ftq_rd_ckpt_valid_rd,
    output wire [ 9:0] ftq_rd_ras_ptr_rd,
    output wire [93:0] ftq_rd_ras_top_rd,
    output wire [ 3:0] ftq_rd_ras_op_rd,
    output wire [93:0] ftq_rd_ras_push_rd,
    output wire [ 1:0] ftq_bdisc_rd,

    // Retire, lane l at field l
    output wire [  1:0] ftq_rt_valid,
    output wire         ftq_rt_hart,
    output wire [ 11:0] ftq_rt_idx,
    output wire [  3:0] ftq_rt_role,
    output wire [  7:0] ftq_rt_outcome,
    output wire [683:0] ftq_rt_entry,
    output wire [ 93:0] ftq_rt_next_pc,
    output wire [  1:0] ftq_rt_disc_valid,
    output wire [  7:0] ftq_rt_disc_off,
    output wire [  5:0] ftq_rt_disc_type,
    output wire [  1:0] ftq_rt_disc_cmp,
    output wire [  1:0] ftq_rt_disc_taken,

    // PMU
    output wire [25:0] ftq_events
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "akb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IDX_W = AKB_FTQ_IDX_W;
  localparam integer CNT_W = AKB_FTQ_IDX_W + 1;
  localparam integer CE_W = AKB_CE_W;
  localparam integer HALF = FTQ_DEPTH / 2;
  localparam integer VIEW_W = AKB_CE_W + 10;
  localparam integer RD_PORTS = 5;
  localparam integer NX_PORTS = 2;
  localparam integer CK_PORTS = 3;
  localparam integer CKPT_W = AKB_RAS_PTR_W + AKB_PC_W;

  localparam integer LAST = FTQ_DEPTH - 1;
  localparam integer HLAST = HALF - 1;

  localparam [IDX_W-1:0] HALF_IDX = HALF[IDX_W-1:0];
  localparam [IDX_W-1:0] LAST_IDX = LAST[IDX_W-1:0];
  localparam [IDX_W-1:0] HLAST_IDX = HLAST[IDX_W-1:0];
  localparam [CNT_W-1:0] HALF_CNT = HALF[CNT_W-1:0];
  localparam [CNT_W-1:0] FULL_CNT = FTQ_DEPTH[CNT_W-1:0];

  // Read ports of the entry array
  localparam integer RP_DEC = 0;
  localparam integer RP_EXE = 1;
  localparam integer RP_FETCH = 2;

  // ===========================================================================
  // Queue state
  // ===========================================================================
  reg ftq_two_hart_q;
  reg [2*IDX_W-1:0] ftq_head_q;
  reg [2*IDX_W-1:0] ftq_tail_q;
  reg [2*IDX_W-1:0] ftq_fptr_q;
  reg [2*CNT_W-1:0] ftq_count_q;
  reg [2*CNT_W-1:0] ftq_pend_q;
  reg [FTQ_DEPTH-1:0] ftq_vld_q;
  reg [FTQ_DEPTH-1:0] ftq_blank_q;
  reg [2*FTQ_DEPTH-1:0] ftq_role_q;

  // Halves of the current mode
  wire [2*IDX_W-1:0] ftq_base = {HALF_IDX, {IDX_W{1'b0}}};
  wire [2*IDX_W-1:0] ftq_last = {LAST_IDX, ftq_two_hart_q ? HLAST_IDX : LAST_IDX};
  wire [2*CNT_W-1:0] ftq_size = {
    ftq_two_hart_q ? HALF_CNT : {CNT_W{1'b0}}, ftq_two_hart_q ? HALF_CNT : FULL_CNT
  };

  function automatic [IDX_W-1:0] next_idx;
    input [IDX_W-1:0] idx;
    input [IDX_W-1:0] base;
    input [IDX_W-1:0] last;
    begin
      next_idx = (idx == last) ? base : idx + 1'b1;
    end
  endfunction

  // Entries after the head, the tail and the fetch pointer
  reg [2*IDX_W-1:0] ftq_head_nx;
  reg [2*IDX_W-1:0] ftq_head_nx2;
  reg [2*IDX_W-1:0] ftq_tail_nx;
  reg [2*IDX_W-1:0] ftq_fptr_nx;

  integer ph;
  always @(*) begin
    for (ph = 0; ph < 2; ph = ph + 1) begin : hart_ptr
      reg [IDX_W-1:0] base;
      reg [IDX_W-1:0] last;
      base = ftq_base[ph*IDX_W+:IDX_W];
      last = ftq_last[ph*IDX_W+:IDX_W];
      ftq_head_nx[ph*IDX_W+:IDX_W] = next_idx(ftq_head_q[ph*IDX_W+:IDX_W], base, last);
      ftq_head_nx2[ph*IDX_W+:IDX_W] = next_idx(ftq_head_nx[ph*IDX_W+:IDX_W], base, last);
      ftq_tail_nx[ph*IDX_W+:IDX_W] = next_idx(ftq_tail_q[ph*IDX_W+:IDX_W], base, last);
      ftq_fptr_nx[ph*IDX_W+:IDX_W] = next_idx(ftq_fptr_q[ph*IDX_W+:IDX_W], base, last);
    end
  end

  // Indices past the queue read ALONE from the padding, so that no read
  // leaves the array.
  localparam integer ROLE_SPAN = 1 << IDX_W;

  function automatic [1:0] role_at;
    input [2*FTQ_DEPTH-1:0] roles;
    input [IDX_W-1:0] idx;
    reg [2*ROLE_SPAN-1:0] padded;
    integer entry;
    begin
      for (entry = 0; entry < ROLE_SPAN; entry = entry + 1) begin
        padded[entry*2+:2] = AKB_ROLE_ALONE;
      end
      padded[2*FTQ_DEPTH-1:0] = roles;
      role_at = padded[idx*2+:2];
    end
  endfunction

  // ===========================================================================
  // Submodules
  // ===========================================================================
  wire [1:0] ftq_rd_valid;
  wire [1:0] ftq_rd_all;
  wire [2*IDX_W-1:0] ftq_rd_idx;
  wire [2*CNT_W-1:0] ftq_rd_pos;
  wire [1:0] ftq_rd_pend;
  wire [1:0] ftq_cor_we;
  wire [2*IDX_W-1:0] ftq_cor_idx;
  wire [93:0] ftq_cor_next;
  wire [3:0] ftq_cor_reach;
  wire [3:0] ftq_cor_taken;
  wire [19:0] ftq_cor_disc;
  wire ftq_ev_dec;
  wire ftq_ev_exe;
  wire ftq_ev_flush;
  wire [IDX_W-1:0] ftq_dec_idx;
  wire [IDX_W-1:0] ftq_exe_idx;
  wire [3*IDX_W-1:0] ftq_all_idx;
  wire [CK_PORTS*CKPT_W-1:0] ftq_all_ckpt;
  wire [2*IDX_W-1:0] ftq_rt_rd_idx;
  wire [2*IDX_W-1:0] ftq_rt_nx_idx;
  wire [2*IDX_W-1:0] ftq_head_n;
  wire [2*IDX_W-1:0] ftq_head_nx_n;
  wire [2*CNT_W-1:0] ftq_count_n;
  wire [3:0] ftq_rt_lanes;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] ftq_rt_ignored;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3*IDX_W-1:0] ftq_fetch_idx;
  wire [3:0] ftq_fetch_load;
  wire [1:0] ftq_fetch_acc;
  wire [63:0] ftq_discard;
  wire [RD_PORTS*IDX_W-1:0] ftq_port_idx;
  // The fetch ports read no discovered branch
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RD_PORTS*VIEW_W-1:0] ftq_port_view;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [1:0] ftq_cmt_we;
  wire [2*IDX_W-1:0] ftq_cmt_idx;

  wire [NX_PORTS*VIEW_W-1:0] ftq_rt_view;

  assign ftq_port_idx = {ftq_fetch_idx, ftq_exe_idx, ftq_dec_idx};

  wire [VIEW_W-1:0] ftq_dec_view = ftq_port_view[RP_DEC*VIEW_W+:VIEW_W];
  wire [VIEW_W-1:0] ftq_exe_view = ftq_port_view[RP_EXE*VIEW_W+:VIEW_W];
  wire [3*CE_W-1:0] ftq_fetch_view = {
    ftq_port_view[(RP_FETCH+2)*VIEW_W+:CE_W],
    ftq_port_view[(RP_FETCH+1)*VIEW_W+:CE_W],
    ftq_port_view[RP_FETCH*VIEW_W+:CE_W]
  };

  wire [3:0] ftq_rt_view_role = {
    role_at(ftq_role_q, ftq_rt_rd_idx[IDX_W+:IDX_W]), role_at(ftq_role_q, ftq_rt_rd_idx[0+:IDX_W])
  };
  wire [5:0] ftq_fetch_role = {
    role_at(ftq_role_q, ftq_fetch_idx[2*IDX_W+:IDX_W]),
    role_at(ftq_role_q, ftq_fetch_idx[IDX_W+:IDX_W]),
    role_at(ftq_role_q, ftq_fetch_idx[0+:IDX_W])
  };

  akb_ftq_store #(
      .FTQ_DEPTH(FTQ_DEPTH),
      .RD_PORTS (RD_PORTS),
      .NX_PORTS (NX_PORTS),
      .CK_PORTS (CK_PORTS)
  ) u_store (
      .clk             (clk),
      .ftq_cmt_we      (ftq_cmt_we),
      .ftq_cmt_idx     (ftq_cmt_idx),
      .ftq_cmt_entry   (pipe_cmt_entry),
      .ftq_cor_we      (ftq_cor_we),
      .ftq_cor_idx     (ftq_cor_idx),
      .ftq_cor_next    (ftq_cor_next),
      .ftq_cor_reach   (ftq_cor_reach),
      .ftq_cor_taken   (ftq_cor_taken),
      .ftq_cor_disc    (ftq_cor_disc),
      .ftq_rd_port_idx (ftq_port_idx),
      .ftq_rd_port_view(ftq_port_view),
      .ftq_nx_port_idx (ftq_rt_nx_idx),
      .ftq_nx_port_view(ftq_rt_view),
      .ftq_ck_port_idx (ftq_all_idx),
      .ftq_ck_port_view(ftq_all_ckpt)
  );

  akb_ftq_redirect u_redirect (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_ready           (ctl_ready),
      .dec_valid_i         (dec_valid_i),
      .dec_hart_i          (dec_hart_i),
      .dec_ftq_idx_i       (dec_ftq_idx_i),
      .dec_offset_i        (dec_offset_i),
      .dec_kind_i          (dec_kind_i),
      .dec_next_pc_i       (dec_next_pc_i),
      .dec_call_i          (dec_call_i),
      .dec_compressed_i    (dec_compressed_i),
      .exe_valid_i         (exe_valid_i),
      .exe_hart_i          (exe_hart_i),
      .exe_ftq_idx_i       (exe_ftq_idx_i),
      .exe_offset_i        (exe_offset_i),
      .exe_taken_i         (exe_taken_i),
      .exe_next_pc_i       (exe_next_pc_i),
      .exe_type_i          (exe_type_i),
      .exe_compressed_i    (exe_compressed_i),
      .ftq_head_q          (ftq_head_q),
      .ftq_tail_q          (ftq_tail_q),
      .ftq_count_q         (ftq_count_q),
      .ftq_size            (ftq_size),
      .ftq_base            (ftq_base),
      .ftq_last            (ftq_last),
      .ftq_head_nx         (ftq_head_nx),
      .ftq_head_nx2        (ftq_head_nx2),
      .ftq_rt_lanes        (ftq_rt_lanes),
      .ftq_fetch_acc       (ftq_fetch_acc),
      .ftq_dec_idx_q       (ftq_dec_idx),
      .ftq_exe_idx_q       (ftq_exe_idx),
      .ftq_dec_view        (ftq_dec_view),
      .ftq_exe_view        (ftq_exe_view),
      .ftq_all_rd_idx      (ftq_all_idx),
      .ftq_all_ckpt        (ftq_all_ckpt),
      .ftq_rd_valid_rd     (ftq_rd_valid),
      .ftq_rd_all_rd       (ftq_rd_all),
      .ftq_rd_exe_rd       (ftq_rd_exe_rd),
      .ftq_rd_idx_rd       (ftq_rd_idx),
      .ftq_rd_off_rd       (ftq_rd_off_rd),
      .ftq_rd_taken_rd     (ftq_rd_taken_rd),
      .ftq_rd_type_rd      (ftq_rd_type_rd),
      .ftq_rd_next_pc_rd   (ftq_rd_next_pc_rd),
      .ftq_rd_ckpt_valid_rd(ftq_rd_ckpt_valid_rd),
      .ftq_rd_ras_ptr_rd   (ftq_rd_ras_ptr_rd),
      .ftq_rd_ras_top_rd   (ftq_rd_ras_top_rd),
      .ftq_rd_ras_op_rd    (ftq_rd_ras_op_rd),
      .ftq_rd_ras_push_rd  (ftq_rd_ras_push_rd),
      .ftq_rd_pos_rd       (ftq_rd_pos),
      .ftq_rd_pend         (ftq_rd_pend),
      .ftq_cor_we          (ftq_cor_we),
      .ftq_cor_idx         (ftq_cor_idx),
      .ftq_cor_next        (ftq_cor_next),
      .ftq_cor_reach       (ftq_cor_reach),
      .ftq_cor_taken       (ftq_cor_taken),
      .ftq_cor_disc        (ftq_cor_disc),
      .ftq_ev_dec_rd       (ftq_ev_dec),
      .ftq_ev_exe_rd       (ftq_ev_exe),
      .ftq_ev_flush_rd     (ftq_ev_flush)
  );

  akb_ftq_retire u_retire (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctl_ready        (ctl_ready),
      .ret_valid_i      (ret_valid_i),
      .ret_hart_i       (ret_hart_i),
      .ret_ftq_idx_i    (ret_ftq_idx_i),
      .ret_outcome_i    (ret_outcome_i),
      .ftq_head_q       (ftq_head_q),
      .ftq_head_nx      (ftq_head_nx),
      .ftq_head_n       (ftq_head_n),
      .ftq_head_nx_n    (ftq_head_nx_n),
      .ftq_count_n      (ftq_count_n),
      .ftq_rt_rd_idx    (ftq_rt_rd_idx),
      .ftq_rt_nx_idx    (ftq_rt_nx_idx),
      .ftq_rt_view      (ftq_rt_view),
      .ftq_rt_view_role (ftq_rt_view_role),
      .ftq_rt_valid     (ftq_rt_valid),
      .ftq_rt_hart      (ftq_rt_hart),
      .ftq_rt_idx       (ftq_rt_idx),
      .ftq_rt_role      (ftq_rt_role),
      .ftq_rt_outcome   (ftq_rt_outcome),
      .ftq_rt_entry     (ftq_rt_entry),
      .ftq_rt_next_pc   (ftq_rt_next_pc),
      .ftq_rt_disc_valid(ftq_rt_disc_valid),
      .ftq_rt_disc_off  (ftq_rt_disc_off),
      .ftq_rt_disc_type (ftq_rt_disc_type),
      .ftq_rt_disc_cmp  (ftq_rt_disc_cmp),
      .ftq_rt_disc_taken(ftq_rt_disc_taken),
      .ftq_rt_lanes     (ftq_rt_lanes),
      .ftq_rt_ignored   (ftq_rt_ignored)
  );

  akb_ftq_fetch u_fetch (
      .clk                (clk),
      .rst_n              (rst_n),
      .ftq_two_hart_q     (ftq_two_hart_q),
      .fetch_valid_o      (fetch_valid_o),
      .fetch_hart_o       (fetch_hart_o),
      .fetch_ftq_idx_o    (fetch_ftq_idx_o),
      .fetch_role_o       (fetch_role_o),
      .fetch_pc_o         (fetch_pc_o),
      .fetch_end_o        (fetch_end_o),
      .fetch_cross_o      (fetch_cross_o),
      .fetch_slot_valid_o (fetch_slot_valid_o),
      .fetch_slot_offset_o(fetch_slot_offset_o),
      .fetch_slot_taken_o (fetch_slot_taken_o),
      .fetch_next_pc_o    (fetch_next_pc_o),
      .fetch_stall_i      (fetch_stall_i),
      .ftq_fptr_q         (ftq_fptr_q),
      .ftq_fptr_nx        (ftq_fptr_nx),
      .ftq_pend_q         (ftq_pend_q),
      .ftq_rd_pend        (ftq_rd_pend),
      .ftq_discard_rd     (ftq_discard),
      .pipe_cmt_valid     (pipe_cmt_valid),
      .pipe_cmt_hart      (pipe_cmt_hart),
      .pipe_cmt_role      (pipe_cmt_role),
      .pipe_cmt_entry     (pipe_cmt_entry),
      .ftq_fetch_rd_idx   (ftq_fetch_idx),
      .ftq_fetch_view     (ftq_fetch_view),
      .ftq_fetch_role     (ftq_fetch_role),
      .ftq_fetch_load     (ftq_fetch_load),
      .ftq_fetch_acc      (ftq_fetch_acc)
  );

  // ===========================================================================
  // Commit writes
  // ===========================================================================
  // The commit bus excludes blocks killed by a redirect, so a commit and a
  // taken redirect of one hart never meet. The redirect wins if they do.
  assign ftq_cmt_we = pipe_cmt_valid & {2{~ftq_rd_valid[pipe_cmt_hart]}};
  assign ftq_cmt_idx = {
    ftq_tail_nx[pipe_cmt_hart*IDX_W+:IDX_W], ftq_tail_q[pipe_cmt_hart*IDX_W+:IDX_W]
  };

  // ===========================================================================
  // Discard mask
  // ===========================================================================
  reg [63:0] ftq_discard_mask;

  integer mh;
  integer me;
  always @(*) begin
    ftq_discard_mask = 64'd0;
    for (mh = 0; mh < 2; mh = mh + 1) begin
      for (me = 0; me < FTQ_DEPTH; me = me + 1) begin : mask_entry
        reg [IDX_W-1:0] idx;
        reg [IDX_W-1:0] k;
        reg [IDX_W-1:0] tail;
        reg             in_half;
        reg             younger;
        idx = me[IDX_W-1:0];
        k = ftq_rd_idx[mh*IDX_W+:IDX_W];
        tail = ftq_tail_q[mh*IDX_W+:IDX_W];
        in_half = (mh == 0) ? (idx <= ftq_last[0+:IDX_W]) : (ftq_two_hart_q && (idx >= HALF_IDX));
        younger = (k < tail) ? ((idx > k) && (idx < tail)) : ((idx > k) || (idx < tail));
        if (ftq_rd_valid[mh] && in_half && (ftq_rd_all[mh] || younger)) begin
          ftq_discard_mask[me] = 1'b1;
        end
      end
    end
  end

  assign ftq_discard = ftq_discard_mask;

  // ===========================================================================
  // Pointers and counts
  // ===========================================================================
  localparam [CNT_W-1:0] TWO_CNT = 2;

  reg [2*IDX_W-1:0] ftq_head_d;
  reg [2*IDX_W-1:0] ftq_tail_d;
  reg [2*IDX_W-1:0] ftq_fptr_d;
  reg [2*CNT_W-1:0] ftq_count_d;
  reg [2*CNT_W-1:0] ftq_pend_d;

  integer nh;
  always @(*) begin
    for (nh = 0; nh < 2; nh = nh + 1) begin : hart_next
      reg [IDX_W-1:0] base;
      reg [IDX_W-1:0] last;
      reg [IDX_W-1:0] tail;
      reg [IDX_W-1:0] fptr;
      reg [CNT_W-1:0] count;
      reg [CNT_W-1:0] pend;
      reg [CNT_W-1:0] pos_k;
      reg [CNT_W-1:0] pos_f;
      reg [IDX_W-1:0] head_n;
      reg [IDX_W-1:0] k_next;
      reg [      1:0] lanes;
      reg [CNT_W-1:0] n_rt;
      reg [CNT_W-1:0] n_cmt;
      reg [      1:0] n_load;
      reg             add_two;
      reg             add_one;
      reg [CNT_W-1:0] pend_load0;
      reg [CNT_W-1:0] pend_load1;
      reg [CNT_W-1:0] pend_load2;
      base = ftq_base[nh*IDX_W+:IDX_W];
      last = ftq_last[nh*IDX_W+:IDX_W];
      tail = ftq_tail_q[nh*IDX_W+:IDX_W];
      fptr = ftq_fptr_q[nh*IDX_W+:IDX_W];
      count = ftq_count_q[nh*CNT_W+:CNT_W];
      pend = ftq_pend_q[nh*CNT_W+:CNT_W];
      pos_k = ftq_rd_pos[nh*CNT_W+:CNT_W];
      pos_f = count - pend;
      lanes = ftq_rt_lanes[nh*2+:2];
      n_rt = {{(CNT_W - 2) {1'b0}}, lanes[1], lanes[0] & ~lanes[1]};
      n_cmt  = (pipe_cmt_hart == nh[0]) ?
               {{(CNT_W - 2) {1'b0}}, ftq_cmt_we[1], ftq_cmt_we[0] & ~ftq_cmt_we[1]} :
               {CNT_W{1'b0}};
      n_load = ftq_fetch_load[nh*2+:2];
      head_n = lanes[1] ? ftq_head_nx2[nh*IDX_W+:IDX_W] :
               lanes[0] ? ftq_head_nx[nh*IDX_W+:IDX_W] : ftq_head_q[nh*IDX_W+:IDX_W];
      k_next = next_idx(ftq_rd_idx[nh*IDX_W+:IDX_W], base, last);

      // Pending count without a redirect, one candidate per load count. The
      // load count comes from the fetch accept behind the discard mask, so
      // it only picks among finished sums. Without a redirect of the hart
      // its commit lanes are the commit valids.
      add_two = (pipe_cmt_hart == nh[0]) & pipe_cmt_valid[1];
      add_one = (pipe_cmt_hart == nh[0]) & pipe_cmt_valid[0] & ~pipe_cmt_valid[1];
      pend_load0 = add_two ? pend + TWO_CNT : add_one ? pend + 1'b1 : pend;
      pend_load1 = add_two ? pend + 1'b1 : add_one ? pend : pend - 1'b1;
      pend_load2 = add_two ? pend : add_one ? pend - 1'b1 : pend - TWO_CNT;

      ftq_head_d[nh*IDX_W+:IDX_W] = head_n;
      if (ftq_rd_valid[nh] && ftq_rd_all[nh]) begin
        ftq_tail_d[nh*IDX_W+:IDX_W]  = head_n;
        ftq_fptr_d[nh*IDX_W+:IDX_W]  = head_n;
        ftq_count_d[nh*CNT_W+:CNT_W] = {CNT_W{1'b0}};
        ftq_pend_d[nh*CNT_W+:CNT_W]  = {CNT_W{1'b0}};
      end else if (ftq_rd_valid[nh]) begin
        ftq_tail_d[nh*IDX_W+:IDX_W]  = k_next;
        ftq_count_d[nh*CNT_W+:CNT_W] = pos_k + 1'b1 - n_rt;
        if (pos_f > pos_k) begin
          ftq_fptr_d[nh*IDX_W+:IDX_W] = k_next;
          ftq_pend_d[nh*CNT_W+:CNT_W] = {CNT_W{1'b0}};
        end else begin
          ftq_fptr_d[nh*IDX_W+:IDX_W] = fptr;
          ftq_pend_d[nh*CNT_W+:CNT_W] = pos_k + 1'b1 - pos_f;
        end
      end else begin
        ftq_tail_d[nh*IDX_W+:IDX_W] = n_cmt[1] ? next_idx(ftq_tail_nx[nh*IDX_W+:IDX_W], base, last)
            : n_cmt[0] ? ftq_tail_nx[nh*IDX_W+:IDX_W] : tail;
        ftq_fptr_d[nh*IDX_W+:IDX_W] = n_load[1] ? next_idx(ftq_fptr_nx[nh*IDX_W+:IDX_W], base, last)
            : n_load[0] ? ftq_fptr_nx[nh*IDX_W+:IDX_W] : fptr;
        ftq_count_d[nh*CNT_W+:CNT_W] = count + n_cmt - n_rt;
        ftq_pend_d[nh*CNT_W+:CNT_W] = n_load[1] ? pend_load2 : n_load[0] ? pend_load1 : pend_load0;
      end
    end
  end

  // A hart-mode change is applied only with both halves empty, so the
  // pointers restart at the bases of the new halves.
  wire ftq_mode_change = (ctl_two_hart != ftq_two_hart_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftq_two_hart_q <= 1'b0;
      ftq_head_q     <= {HALF_IDX, {IDX_W{1'b0}}};
      ftq_tail_q     <= {HALF_IDX, {IDX_W{1'b0}}};
      ftq_fptr_q     <= {HALF_IDX, {IDX_W{1'b0}}};
      ftq_count_q    <= {2 * CNT_W{1'b0}};
      ftq_pend_q     <= {2 * CNT_W{1'b0}};
    end else if (ftq_mode_change) begin
      ftq_two_hart_q <= ctl_two_hart;
      ftq_head_q     <= {HALF_IDX, {IDX_W{1'b0}}};
      ftq_tail_q     <= {HALF_IDX, {IDX_W{1'b0}}};
      ftq_fptr_q     <= {HALF_IDX, {IDX_W{1'b0}}};
      ftq_count_q    <= {2 * CNT_W{1'b0}};
      ftq_pend_q     <= {2 * CNT_W{1'b0}};
    end else begin
      ftq_head_q  <= ftq_head_d;
      ftq_tail_q  <= ftq_tail_d;
      ftq_fptr_q  <= ftq_fptr_d;
      ftq_count_q <= ftq_count_d;
      ftq_pend_q  <= ftq_pend_d;
    end
  end

  // Head and the entry after it in the next cycle, for the registered
  // retire reads
  wire [2*IDX_W-1:0] ftq_last_n = {LAST_IDX, ctl_two_hart ? HLAST_IDX : LAST_IDX};

  assign ftq_head_n = ftq_mode_change ? {HALF_IDX, {IDX_W{1'b0}}} : ftq_head_d;
  assign ftq_head_nx_n = {
    next_idx(ftq_head_n[IDX_W+:IDX_W], ftq_base[IDX_W+:IDX_W], ftq_last_n[IDX_W+:IDX_W]),
    next_idx(ftq_head_n[0+:IDX_W], ftq_base[0+:IDX_W], ftq_last_n[0+:IDX_W])
  };

  // ===========================================================================
  // Held entries, blank bits and roles
  // ===========================================================================
  // A redirect at a FIRST discards its SECOND, so the FIRST stands alone
  // from the next cycle on.
  wire [1:0] ftq_role_cmt0 = pipe_cmt_role[1:0];
  wire [1:0] ftq_role_cmt1 = pipe_cmt_role[3:2];

  integer ve;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftq_vld_q   <= {FTQ_DEPTH{1'b0}};
      ftq_blank_q <= {FTQ_DEPTH{1'b0}};
      ftq_role_q  <= {2 * FTQ_DEPTH{1'b0}};
    end else begin
      for (ve = 0; ve < FTQ_DEPTH; ve = ve + 1) begin
        if (ftq_mode_change) begin
          ftq_vld_q[ve] <= 1'b0;
        end else if (ftq_cmt_we[0] && (ftq_cmt_idx[0+:IDX_W] == ve[IDX_W-1:0])) begin
          ftq_vld_q[ve]       <= 1'b1;
          ftq_blank_q[ve]     <= pipe_cmt_entry[AKB_CE_BLANK_BIT];
          ftq_role_q[ve*2+:2] <= ftq_role_cmt0;
        end else if (ftq_cmt_we[1] && (ftq_cmt_idx[IDX_W+:IDX_W] == ve[IDX_W-1:0])) begin
          ftq_vld_q[ve]       <= 1'b1;
          ftq_blank_q[ve]     <= pipe_cmt_entry[CE_W+AKB_CE_BLANK_BIT];
          ftq_role_q[ve*2+:2] <= ftq_role_cmt1;
        end else if (ftq_discard[ve] ||
                     (ftq_rt_lanes[0] && (ftq_head_q[0+:IDX_W] == ve[IDX_W-1:0])) ||
                     (ftq_rt_lanes[1] && (ftq_head_nx[0+:IDX_W] == ve[IDX_W-1:0])) ||
                     (ftq_rt_lanes[2] && (ftq_head_q[IDX_W+:IDX_W] == ve[IDX_W-1:0])) ||
                     (ftq_rt_lanes[3] && (ftq_head_nx[IDX_W+:IDX_W] == ve[IDX_W-1:0]))) begin
          ftq_vld_q[ve] <= 1'b0;
        end else if ((ftq_cor_we[0] && (ftq_cor_idx[0+:IDX_W] == ve[IDX_W-1:0])) ||
                     (ftq_cor_we[1] && (ftq_cor_idx[IDX_W+:IDX_W] == ve[IDX_W-1:0]))) begin
          if (ftq_role_q[ve*2+:2] == AKB_ROLE_FIRST) begin
            ftq_role_q[ve*2+:2] <= AKB_ROLE_ALONE;
          end
        end
      end
    end
  end

  // ===========================================================================
  // SECOND discarded after its FIRST retired
  // ===========================================================================
  // Only a flush-all discards the head, so only a flush-all can discard a
  // SECOND whose FIRST is gone. That SECOND is the head, or the entry after
  // a FIRST that retires alone in the same cycle.
  reg [1:0] ftq_bdisc;

  integer bh;
  always @(*) begin
    for (bh = 0; bh < 2; bh = bh + 1) begin : hart_bdisc
      reg [1:0] head_role;
      reg [1:0] lanes;
      head_role = role_at(ftq_role_q, ftq_head_q[bh*IDX_W+:IDX_W]);
      lanes = ftq_rt_lanes[bh*2+:2];
      ftq_bdisc[bh] = ftq_rd_all[bh] &
                      ((lanes == 2'b01) ? (head_role == AKB_ROLE_FIRST) :
                       (lanes == 2'b00) & (ftq_count_q[bh*CNT_W+:CNT_W] != {CNT_W{1'b0}}) &
                       (head_role == AKB_ROLE_SECOND));
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  // A half holds at most 48 entries, so the free count fits the port
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CNT_W-1:0] ftq_free0 = ftq_size[0+:CNT_W] - ftq_count_q[0+:CNT_W];
  wire [CNT_W-1:0] ftq_free1 = ftq_size[CNT_W+:CNT_W] - ftq_count_q[CNT_W+:CNT_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire ftq_full0 = (ftq_count_q[0+:CNT_W] == ftq_size[0+:CNT_W]);
  wire ftq_full1 = ftq_two_hart_q & (ftq_count_q[CNT_W+:CNT_W] == ftq_size[CNT_W+:CNT_W]);

  assign ftq_free        = {ftq_free1[IDX_W-1:0], ftq_free0[IDX_W-1:0]};

  // Count and free count of the next cycle. The pipe registers its credit
  // from the free count, because the subtract and compare behind the count
  // register missed the clock at the P0 hart pick.
  assign ftq_count_n = ftq_mode_change ? {2 * CNT_W{1'b0}} : ftq_count_d;
  wire [2*CNT_W-1:0] ftq_size_n = {
    ctl_two_hart ? HALF_CNT : {CNT_W{1'b0}}, ctl_two_hart ? HALF_CNT : FULL_CNT
  };

  // Free count for no, one and two commits, hart h at field h, commits c at
  // field c within it. The commit valids come late from the P3 check, so the
  // pipe compares all three and lets the valids pick among its results.
  reg [6*IDX_W-1:0] ftq_free_cmt;

  integer fh;
  always @(*) begin
    for (fh = 0; fh < 2; fh = fh + 1) begin : hart_free
      reg [CNT_W-1:0] size_n;
      reg [      1:0] lanes;
      reg [CNT_W-1:0] n_rt;
      reg [CNT_W-1:0] free_base;
      reg [CNT_W-1:0] free_none;
      // A half holds at most 48 entries, so each count fits its field
      /* verilator lint_off UNUSEDSIGNAL */
      reg [CNT_W-1:0] free_one;
      reg [CNT_W-1:0] free_two;
      /* verilator lint_on UNUSEDSIGNAL */
      reg             open;
      size_n = ftq_size_n[fh*CNT_W+:CNT_W];
      lanes = ftq_rt_lanes[fh*2+:2];
      n_rt = {{(CNT_W - 2) {1'b0}}, lanes[1], lanes[0] & ~lanes[1]};
      free_base = size_n - ftq_count_q[fh*CNT_W+:CNT_W] + n_rt;
      free_none = ftq_mode_change ? size_n : ~ftq_rd_valid[fh] ? free_base
                : ftq_rd_all[fh] ? size_n : size_n - ftq_rd_pos[fh*CNT_W+:CNT_W] - 1'b1 + n_rt;
      open = ~ftq_mode_change & ~ftq_rd_valid[fh] & (pipe_cmt_hart == fh[0]);
      free_one = open ? free_base - 1'b1 : free_none;
      free_two = open ? free_base - TWO_CNT : free_none;
      ftq_free_cmt[fh*3*IDX_W+:3*IDX_W] = {
        free_two[IDX_W-1:0], free_one[IDX_W-1:0], free_none[IDX_W-1:0]
      };
    end
  end

  assign ftq_free_cmt_n  = ftq_free_cmt;
  assign ftq_tail_idx    = ftq_tail_q;
  assign ftq_head_idx    = ftq_head_q;
  assign ftq_nonblank    = |(ftq_vld_q & ~ftq_blank_q);
  assign ftq_empty       = (ftq_count_q == {2 * CNT_W{1'b0}});
  assign ftq_rd_valid_rd = ftq_rd_valid;
  assign ftq_rd_all_rd   = ftq_rd_all;
  assign ftq_rd_idx_rd   = ftq_rd_idx;
  assign ftq_bdisc_rd    = ftq_bdisc;

  reg [AKB_EV_W-1:0] ftq_ev;
  always @(*) begin
    ftq_ev                      = {AKB_EV_W{1'b0}};
    ftq_ev[AKB_EV_DEC_REDIRECT] = ftq_ev_dec;
    ftq_ev[AKB_EV_EXE_REDIRECT] = ftq_ev_exe;
    ftq_ev[AKB_EV_FLUSH]        = ftq_ev_flush;
    ftq_ev[AKB_EV_FTQ_FULL]     = ftq_full0 | ftq_full1;
    ftq_ev[AKB_EV_FETCH]        = |ftq_fetch_acc;
    ftq_ev[AKB_EV_RETIRE]       = ftq_rt_valid[0];
  end

  assign ftq_events = ftq_ev;

endmodule
