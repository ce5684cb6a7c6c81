// =============================================================================
// akb_ftq_redirect.v
// Redirect intake, arbitration and entry correction
// =============================================================================

module akb_ftq_redirect (
    input wire clk,
    input wire rst_n,
    input wire ctl_ready,

    // Decode redirect
    input wire        dec_valid_i,
    input wire        dec_hart_i,
    input wire [ 5:0] dec_ftq_idx_i,
    input wire [ 3:0] dec_offset_i,
    input wire        dec_kind_i,
    // Bit 0 of a PC is zero
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [47:0] dec_next_pc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire        dec_call_i,
    input wire        dec_compressed_i,

    // Execute redirect
    input wire        exe_valid_i,
    input wire        exe_hart_i,
    input wire [ 5:0] exe_ftq_idx_i,
    input wire [ 3:0] exe_offset_i,
    input wire        exe_taken_i,
    // Bit 0 of a PC is zero
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [47:0] exe_next_pc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [ 2:0] exe_type_i,
    input wire        exe_compressed_i,

    // Queue state, hart h at field h
    input wire [11:0] ftq_head_q,
    input wire [11:0] ftq_tail_q,
    input wire [13:0] ftq_count_q,
    input wire [13:0] ftq_size,
    input wire [11:0] ftq_base,
    input wire [11:0] ftq_last,
    input wire [11:0] ftq_head_nx,
    input wire [11:0] ftq_head_nx2,
    input wire [ 3:0] ftq_rt_lanes,
    input wire [ 1:0] ftq_fetch_acc,

    // Entry reads
    output wire [  5:0] ftq_dec_idx_q,
    output wire [  5:0] ftq_exe_idx_q,
    input  wire [351:0] ftq_dec_view,
    input  wire [351:0] ftq_exe_view,

    // Checkpoints of the execute hart's head and the two entries after it
    output wire [ 17:0] ftq_all_rd_idx,
    input  wire [155:0] ftq_all_ckpt,

    // Redirect outputs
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
    output wire [13:0] ftq_rd_pos_rd,
    output wire [ 1:0] ftq_rd_pend,

    // Correction of entry k
    output wire [ 1:0] ftq_cor_we,
    output wire [11:0] ftq_cor_idx,
    output wire [93:0] ftq_cor_next,
    output wire [ 3:0] ftq_cor_reach,
    output wire [ 3:0] ftq_cor_taken,
    output wire [19:0] ftq_cor_disc,

    // Events
    output wire ftq_ev_dec_rd,
    output wire ftq_ev_exe_rd,
    output wire ftq_ev_flush_rd
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "akb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IDX_W = AKB_FTQ_IDX_W;
  localparam integer CNT_W = AKB_FTQ_IDX_W + 1;
  localparam integer PC_W = AKB_PC_W;
  localparam integer OFF_W = AKB_OFF_W;
  localparam integer PTR_W = AKB_RAS_PTR_W;

  localparam integer DISC_W = 10;

  localparam [1:0] RAS_NONE = 2'd0;
  localparam [1:0] RAS_PUSH = 2'd1;
  localparam [1:0] RAS_POP = 2'd2;

  // ===========================================================================
  // Port registers (cycle 0)
  // ===========================================================================
  reg [      1:0] ftq_dec_valid_q;
  reg             ftq_dec_hart_q;
  reg [IDX_W-1:0] ftq_dec_k_q;
  reg [OFF_W-1:0] ftq_dec_off_q;
  reg             ftq_dec_kind_q;
  reg [ PC_W-1:0] ftq_dec_next_q;
  reg             ftq_dec_call_q;
  reg             ftq_dec_cmp_q;

  reg [      1:0] ftq_exe_valid_q;
  reg             ftq_exe_hart_q;
  reg [IDX_W-1:0] ftq_exe_k_q;
  reg [OFF_W-1:0] ftq_exe_off_q;
  reg             ftq_exe_taken_q;
  reg [ PC_W-1:0] ftq_exe_next_q;
  reg [      2:0] ftq_exe_type_q;
  reg             ftq_exe_cmp_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftq_dec_valid_q <= 2'b00;
      ftq_dec_hart_q  <= 1'b0;
      ftq_dec_k_q     <= {IDX_W{1'b0}};
      ftq_dec_off_q   <= {OFF_W{1'b0}};
      ftq_dec_kind_q  <= 1'b0;
      ftq_dec_next_q  <= {PC_W{1'b0}};
      ftq_dec_call_q  <= 1'b0;
      ftq_dec_cmp_q   <= 1'b0;
      ftq_exe_valid_q <= 2'b00;
      ftq_exe_hart_q  <= 1'b0;
      ftq_exe_k_q     <= {IDX_W{1'b0}};
      ftq_exe_off_q   <= {OFF_W{1'b0}};
      ftq_exe_taken_q <= 1'b0;
      ftq_exe_next_q  <= {PC_W{1'b0}};
      ftq_exe_type_q  <= 3'd0;
      ftq_exe_cmp_q   <= 1'b0;
    end else begin
      ftq_dec_valid_q <= {dec_hart_i, ~dec_hart_i} & {2{dec_valid_i & ctl_ready}};
      ftq_exe_valid_q <= {exe_hart_i, ~exe_hart_i} & {2{exe_valid_i & ctl_ready}};
      if (dec_valid_i) begin
        ftq_dec_hart_q <= dec_hart_i;
        ftq_dec_k_q    <= dec_ftq_idx_i;
        ftq_dec_off_q  <= dec_offset_i;
        ftq_dec_kind_q <= dec_kind_i;
        ftq_dec_next_q <= dec_next_pc_i[AKB_VA_W-1:1];
        ftq_dec_call_q <= dec_call_i;
        ftq_dec_cmp_q  <= dec_compressed_i;
      end
      if (exe_valid_i) begin
        ftq_exe_hart_q  <= exe_hart_i;
        ftq_exe_k_q     <= exe_ftq_idx_i;
        ftq_exe_off_q   <= exe_offset_i;
        ftq_exe_taken_q <= exe_taken_i;
        ftq_exe_next_q  <= exe_next_pc_i[AKB_VA_W-1:1];
        ftq_exe_type_q  <= exe_type_i;
        ftq_exe_cmp_q   <= exe_compressed_i;
      end
    end
  end

  assign ftq_dec_idx_q = ftq_dec_k_q;
  assign ftq_exe_idx_q = ftq_exe_k_q;
  assign ftq_rd_pend   = ftq_dec_valid_q | ftq_exe_valid_q;

  // ===========================================================================
  // Positions
  // ===========================================================================
  // Position of an index from the head of its hart, in FTQ order. Only the
  // queue update reads it, so it stays off the acceptance path.
  function [CNT_W-1:0] age_of;
    input [IDX_W-1:0] idx;
    input [IDX_W-1:0] head;
    input [CNT_W-1:0] size;
    reg [CNT_W-1:0] diff;
    begin
      diff   = {1'b0, idx} - {1'b0, head};
      age_of = (idx >= head) ? diff : diff + size;
    end
  endfunction

  wire [IDX_W-1:0] ftq_dec_head = ftq_head_q[ftq_dec_hart_q*IDX_W+:IDX_W];
  wire [IDX_W-1:0] ftq_exe_head = ftq_head_q[ftq_exe_hart_q*IDX_W+:IDX_W];
  wire [CNT_W-1:0] ftq_dec_size = ftq_size[ftq_dec_hart_q*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ftq_exe_size = ftq_size[ftq_exe_hart_q*CNT_W+:CNT_W];

  wire [CNT_W-1:0] ftq_dec_pos = age_of(ftq_dec_k_q, ftq_dec_head, ftq_dec_size);
  wire [CNT_W-1:0] ftq_exe_pos = age_of(ftq_exe_k_q, ftq_exe_head, ftq_exe_size);

  // ===========================================================================
  // Hold and window checks, per hart
  // ===========================================================================
  // The checks compare indexes with the head, the tail and the window entry
  // of each hart instead of subtracting positions from a head picked by the
  // hart bit. That subtract and compare chain missed the clock at the return
  // stack and the P0 PC. Both forms agree for indexes inside the hart's half,
  // and an index outside it is never held.

  // Entry a comes before entry b in FTQ order
  function ahead_of;
    input [IDX_W-1:0] a;
    input [IDX_W-1:0] b;
    input [IDX_W-1:0] head;
    reg a_up;
    reg b_up;
    begin
      a_up     = (a >= head);
      b_up     = (b >= head);
      ahead_of = (a_up != b_up) ? a_up : (a < b);
    end
  endfunction

  // The tail is the head plus the count, wrapped in the half, so a full half
  // has its tail at the head.
  function held_at;
    input [IDX_W-1:0] idx;
    input [IDX_W-1:0] head;
    input [IDX_W-1:0] tail;
    input some;
    begin
      held_at = some & ((head < tail) ? ((idx >= head) & (idx < tail))
                                      : ((idx >= head) | (idx < tail)));
    end
  endfunction

  // A redirect passes when the window is closed or when it names an
  // instruction older than the one that opened it.
  function window_pass;
    input open;
    input none;
    input [IDX_W-1:0] win_idx;
    input [OFF_W-1:0] win_off;
    input [IDX_W-1:0] head;
    input [IDX_W-1:0] idx;
    input [OFF_W-1:0] off;
    begin
      window_pass = ~open |
          (~none & (ahead_of(idx, win_idx, head) | ((idx == win_idx) & (off < win_off))));
    end
  endfunction

  reg [1:0] ftq_win_open_q;
  reg [1:0] ftq_win_none_q;
  reg [2*IDX_W-1:0] ftq_win_idx_q;
  reg [2*OFF_W-1:0] ftq_win_off_q;

  wire [1:0] ftq_dec_held_h;
  wire [1:0] ftq_exe_held_h;
  wire [1:0] ftq_dec_win_h;
  wire [1:0] ftq_exe_win_h;
  wire [1:0] ftq_dec_older_h;

  genvar ch;
  generate
    for (ch = 0; ch < 2; ch = ch + 1) begin : g_check
      wire [IDX_W-1:0] head = ftq_head_q[ch*IDX_W+:IDX_W];
      wire [IDX_W-1:0] tail = ftq_tail_q[ch*IDX_W+:IDX_W];
      wire [IDX_W-1:0] base = ftq_base[ch*IDX_W+:IDX_W];
      wire [IDX_W-1:0] last = ftq_last[ch*IDX_W+:IDX_W];
      wire some = (ftq_count_q[ch*CNT_W+:CNT_W] != {CNT_W{1'b0}});
      wire [IDX_W-1:0] win_idx = ftq_win_idx_q[ch*IDX_W+:IDX_W];
      wire [OFF_W-1:0] win_off = ftq_win_off_q[ch*OFF_W+:OFF_W];

      wire dec_in_half = (ftq_dec_k_q >= base) & (ftq_dec_k_q <= last);
      wire exe_in_half = (ftq_exe_k_q >= base) & (ftq_exe_k_q <= last);

      assign ftq_dec_held_h[ch] = dec_in_half & held_at(ftq_dec_k_q, head, tail, some);
      assign ftq_exe_held_h[ch] = exe_in_half & held_at(ftq_exe_k_q, head, tail, some);

      assign ftq_dec_win_h[ch] = window_pass(
          ftq_win_open_q[ch], ftq_win_none_q[ch], win_idx, win_off, head, ftq_dec_k_q, ftq_dec_off_q
      );
      assign ftq_exe_win_h[ch] = window_pass(
          ftq_win_open_q[ch], ftq_win_none_q[ch], win_idx, win_off, head, ftq_exe_k_q, ftq_exe_off_q
      );

      assign ftq_dec_older_h[ch] = ahead_of(
          ftq_dec_k_q, ftq_exe_k_q, head
      ) | ((ftq_dec_k_q == ftq_exe_k_q) & (ftq_dec_off_q < ftq_exe_off_q));
    end
  endgenerate

  // ===========================================================================
  // Acceptance and arbitration (cycle 1)
  // ===========================================================================
  wire ftq_exe_all = (ftq_exe_type_q == AKB_RD_FLUSH_ALL);
  wire ftq_exe_flush = (ftq_exe_type_q == AKB_RD_FLUSH);

  // Port valids are registered per hart, so no hart select precedes these
  wire [1:0] ftq_dec_ok = ftq_dec_valid_q & ftq_dec_held_h & ftq_dec_win_h;
  wire [1:0] ftq_exe_ok = ftq_exe_valid_q & ({2{ftq_exe_all}} | (ftq_exe_held_h & ftq_exe_win_h));
  wire [1:0] ftq_exe_wins = {2{ftq_exe_all}} | ~ftq_dec_older_h;

  wire [1:0] ftq_sel_dec = ftq_dec_ok & ~(ftq_exe_ok & ftq_exe_wins);
  wire [1:0] ftq_sel_exe = ftq_exe_ok & ~(ftq_dec_ok & ~ftq_exe_wins);

  wire ftq_dec_acc = |ftq_sel_dec;
  wire ftq_exe_acc = |ftq_sel_exe;

  assign ftq_ev_dec_rd   = ftq_dec_acc;
  assign ftq_ev_exe_rd   = ftq_exe_acc & ~ftq_exe_all & ~ftq_exe_flush;
  assign ftq_ev_flush_rd = ftq_exe_acc & (ftq_exe_all | ftq_exe_flush);

  // ===========================================================================
  // Correction of entry k, per source
  // ===========================================================================
  // Decode redirect as a branch: NOT_BRANCH is no branch, JUMP is a taken
  // JUMP or CALL.
  wire ftq_dec_br = (ftq_dec_kind_q == AKB_DEC_JUMP);
  wire [2:0] ftq_dec_type = ftq_dec_br ? (ftq_dec_call_q ? AKB_BR_CALL : AKB_BR_JUMP) : AKB_RD_FLUSH;
  wire ftq_dec_tkn = ftq_dec_br;

  wire ftq_exe_br = ~ftq_exe_all & ~ftq_exe_flush;
  wire ftq_exe_tkn = ftq_exe_br & ftq_exe_taken_q;

  wire [1:0] ftq_dec_reach;
  wire [1:0] ftq_dec_taken;
  wire [DISC_W-1:0] ftq_dec_disc;
  wire [1:0] ftq_exe_reach;
  wire [1:0] ftq_exe_taken;
  wire [DISC_W-1:0] ftq_exe_disc;

  akb_ftq_correct u_cor_dec (
      .ftq_view     (ftq_dec_view),
      .ftq_off      (ftq_dec_off_q),
      .ftq_branch   (ftq_dec_br),
      .ftq_taken    (ftq_dec_tkn),
      .ftq_type     (ftq_dec_type),
      .ftq_cmp      (ftq_dec_cmp_q),
      .ftq_cor_reach(ftq_dec_reach),
      .ftq_cor_taken(ftq_dec_taken),
      .ftq_cor_disc (ftq_dec_disc)
  );

  akb_ftq_correct u_cor_exe (
      .ftq_view     (ftq_exe_view),
      .ftq_off      (ftq_exe_off_q),
      .ftq_branch   (ftq_exe_br),
      .ftq_taken    (ftq_exe_tkn),
      .ftq_type     (ftq_exe_type_q),
      .ftq_cmp      (ftq_exe_cmp_q),
      .ftq_cor_reach(ftq_exe_reach),
      .ftq_cor_taken(ftq_exe_taken),
      .ftq_cor_disc (ftq_exe_disc)
  );

  // RAS operation and push address
  function [1:0] ras_op_of;
    input branch;
    input taken;
    input [2:0] btype;
    begin
      if (branch && taken && ((btype == AKB_BR_CALL) || (btype == AKB_BR_ICALL))) begin
        ras_op_of = RAS_PUSH;
      end else if (branch && taken && (btype == AKB_BR_RET)) begin
        ras_op_of = RAS_POP;
      end else begin
        ras_op_of = RAS_NONE;
      end
    end
  endfunction

  wire [1:0] ftq_dec_op = ras_op_of(ftq_dec_br, ftq_dec_tkn, ftq_dec_type);
  wire [1:0] ftq_exe_op = ras_op_of(ftq_exe_br, ftq_exe_tkn, ftq_exe_type_q);

  wire [PC_W-1:0] ftq_dec_ipc = {ftq_dec_view[AKB_CE_PC_LSB+OFF_W+:PC_W-OFF_W], ftq_dec_off_q};
  wire [PC_W-1:0] ftq_exe_ipc = {ftq_exe_view[AKB_CE_PC_LSB+OFF_W+:PC_W-OFF_W], ftq_exe_off_q};
  wire [PC_W-1:0] ftq_dec_push = ftq_dec_ipc + (ftq_dec_cmp_q ? 47'd1 : 47'd2);
  wire [PC_W-1:0] ftq_exe_push = ftq_exe_ipc + (ftq_exe_cmp_q ? 47'd1 : 47'd2);

  // ===========================================================================
  // Per-hart outputs
  // ===========================================================================
  // One of the two is accepted whenever either passes its checks
  wire [1:0] ftq_rd_valid = ftq_dec_ok | ftq_exe_ok;
  wire [1:0] ftq_rd_all = ftq_sel_exe & {2{ftq_exe_all}};

  // Flush-all restores the checkpoint of the oldest discarded entry. Retires
  // of the same cycle are applied first, so the entry after them is used.
  // Only the execute port carries a flush-all, so its hart picks the reads.
  localparam integer CKPT_W = PTR_W + PC_W;

  assign ftq_all_rd_idx = {
    ftq_head_nx2[ftq_exe_hart_q*IDX_W+:IDX_W],
    ftq_head_nx[ftq_exe_hart_q*IDX_W+:IDX_W],
    ftq_head_q[ftq_exe_hart_q*IDX_W+:IDX_W]
  };

  wire [1:0] ftq_all_lanes = ftq_rt_lanes[ftq_exe_hart_q*2+:2];
  wire [CNT_W-1:0] ftq_all_count = ftq_count_q[ftq_exe_hart_q*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ftq_all_gone = {
    {(CNT_W - 2) {1'b0}}, ftq_all_lanes[1] & ftq_all_lanes[0], ftq_all_lanes[0] & ~ftq_all_lanes[1]
  };
  wire ftq_all_ckpt_valid = (ftq_all_count > ftq_all_gone);
  wire [CKPT_W-1:0] ftq_all_sel = ftq_all_lanes[1] ? ftq_all_ckpt[2*CKPT_W+:CKPT_W] :
                                  ftq_all_lanes[0] ? ftq_all_ckpt[1*CKPT_W+:CKPT_W] :
                                                     ftq_all_ckpt[0*CKPT_W+:CKPT_W];

  reg [2*IDX_W-1:0] ftq_rd_idx;
  reg [2*OFF_W-1:0] ftq_rd_off;
  reg [1:0] ftq_rd_taken;
  reg [5:0] ftq_rd_type;
  reg [2*PC_W-1:0] ftq_rd_next;
  reg [1:0] ftq_rd_ckpt;
  reg [2*PTR_W-1:0] ftq_rd_ptr;
  reg [2*PC_W-1:0] ftq_rd_top;
  reg [3:0] ftq_rd_op;
  reg [2*PC_W-1:0] ftq_rd_push;
  reg [2*CNT_W-1:0] ftq_rd_pos;
  reg [3:0] ftq_rd_reach;
  reg [3:0] ftq_rd_tk;
  reg [2*DISC_W-1:0] ftq_rd_disc;

  integer h;
  always @(*) begin
    for (h = 0; h < 2; h = h + 1) begin
      ftq_rd_idx[h*IDX_W+:IDX_W]    = {IDX_W{1'b0}};
      ftq_rd_off[h*OFF_W+:OFF_W]    = {OFF_W{1'b0}};
      ftq_rd_taken[h]               = 1'b0;
      ftq_rd_type[h*3+:3]           = 3'd0;
      ftq_rd_next[h*PC_W+:PC_W]     = {PC_W{1'b0}};
      ftq_rd_ckpt[h]                = 1'b0;
      ftq_rd_ptr[h*PTR_W+:PTR_W]    = {PTR_W{1'b0}};
      ftq_rd_top[h*PC_W+:PC_W]      = {PC_W{1'b0}};
      ftq_rd_op[h*2+:2]             = RAS_NONE;
      ftq_rd_push[h*PC_W+:PC_W]     = {PC_W{1'b0}};
      ftq_rd_pos[h*CNT_W+:CNT_W]    = {CNT_W{1'b0}};
      ftq_rd_reach[h*2+:2]          = 2'd0;
      ftq_rd_tk[h*2+:2]             = 2'd0;
      ftq_rd_disc[h*DISC_W+:DISC_W] = {DISC_W{1'b0}};
      if (ftq_sel_exe[h]) begin
        ftq_rd_idx[h*IDX_W+:IDX_W]    = ftq_exe_k_q;
        ftq_rd_off[h*OFF_W+:OFF_W]    = ftq_exe_off_q;
        ftq_rd_taken[h]               = ftq_exe_tkn;
        ftq_rd_type[h*3+:3]           = ftq_exe_type_q;
        ftq_rd_next[h*PC_W+:PC_W]     = ftq_exe_next_q;
        ftq_rd_pos[h*CNT_W+:CNT_W]    = ftq_exe_pos;
        ftq_rd_reach[h*2+:2]          = ftq_exe_reach;
        ftq_rd_tk[h*2+:2]             = ftq_exe_taken;
        ftq_rd_disc[h*DISC_W+:DISC_W] = ftq_exe_disc;
        if (ftq_exe_all) begin
          ftq_rd_ckpt[h] = ftq_all_ckpt_valid;
          if (ftq_all_ckpt_valid) begin
            ftq_rd_ptr[h*PTR_W+:PTR_W] = ftq_all_sel[0+:PTR_W];
            ftq_rd_top[h*PC_W+:PC_W]   = ftq_all_sel[PTR_W+:PC_W];
          end
        end else begin
          ftq_rd_ckpt[h]             = 1'b1;
          ftq_rd_ptr[h*PTR_W+:PTR_W] = ftq_exe_view[AKB_CE_RPTR_LSB+:PTR_W];
          ftq_rd_top[h*PC_W+:PC_W]   = ftq_exe_view[AKB_CE_RTOP_LSB+:PC_W];
          ftq_rd_op[h*2+:2]          = ftq_exe_op;
          ftq_rd_push[h*PC_W+:PC_W]  = ftq_exe_push;
        end
      end else if (ftq_sel_dec[h]) begin
        ftq_rd_idx[h*IDX_W+:IDX_W]    = ftq_dec_k_q;
        ftq_rd_off[h*OFF_W+:OFF_W]    = ftq_dec_off_q;
        ftq_rd_taken[h]               = ftq_dec_tkn;
        ftq_rd_type[h*3+:3]           = ftq_dec_type;
        ftq_rd_next[h*PC_W+:PC_W]     = ftq_dec_next_q;
        ftq_rd_ckpt[h]                = 1'b1;
        ftq_rd_ptr[h*PTR_W+:PTR_W]    = ftq_dec_view[AKB_CE_RPTR_LSB+:PTR_W];
        ftq_rd_top[h*PC_W+:PC_W]      = ftq_dec_view[AKB_CE_RTOP_LSB+:PC_W];
        ftq_rd_op[h*2+:2]             = ftq_dec_op;
        ftq_rd_push[h*PC_W+:PC_W]     = ftq_dec_push;
        ftq_rd_pos[h*CNT_W+:CNT_W]    = ftq_dec_pos;
        ftq_rd_reach[h*2+:2]          = ftq_dec_reach;
        ftq_rd_tk[h*2+:2]             = ftq_dec_taken;
        ftq_rd_disc[h*DISC_W+:DISC_W] = ftq_dec_disc;
      end
    end
  end

  assign ftq_rd_valid_rd      = ftq_rd_valid;
  assign ftq_rd_all_rd        = ftq_rd_all;
  assign ftq_rd_exe_rd        = ftq_sel_exe;
  assign ftq_rd_idx_rd        = ftq_rd_idx;
  assign ftq_rd_off_rd        = ftq_rd_off;
  assign ftq_rd_taken_rd      = ftq_rd_taken;
  assign ftq_rd_type_rd       = ftq_rd_type;
  assign ftq_rd_next_pc_rd    = ftq_rd_next;
  assign ftq_rd_ckpt_valid_rd = ftq_rd_ckpt;
  assign ftq_rd_ras_ptr_rd    = ftq_rd_ptr;
  assign ftq_rd_ras_top_rd    = ftq_rd_top;
  assign ftq_rd_ras_op_rd     = ftq_rd_op;
  assign ftq_rd_ras_push_rd   = ftq_rd_push;
  assign ftq_rd_pos_rd        = ftq_rd_pos;

  assign ftq_cor_we           = ftq_rd_valid & ~ftq_rd_all;
  assign ftq_cor_idx          = ftq_rd_idx;
  assign ftq_cor_next         = ftq_rd_next;
  assign ftq_cor_reach        = ftq_rd_reach;
  assign ftq_cor_taken        = ftq_rd_tk;
  assign ftq_cor_disc         = ftq_rd_disc;

  // ===========================================================================
  // Window update
  // ===========================================================================
  integer wh;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftq_win_open_q <= 2'b00;
      ftq_win_none_q <= 2'b00;
      ftq_win_idx_q  <= {2 * IDX_W{1'b0}};
      ftq_win_off_q  <= {2 * OFF_W{1'b0}};
    end else begin
      for (wh = 0; wh < 2; wh = wh + 1) begin
        if (ftq_rd_valid[wh]) begin
          ftq_win_open_q[wh]             <= 1'b1;
          ftq_win_none_q[wh]             <= ftq_rd_all[wh];
          ftq_win_idx_q[wh*IDX_W+:IDX_W] <= ftq_rd_idx[wh*IDX_W+:IDX_W];
          ftq_win_off_q[wh*OFF_W+:OFF_W] <= ftq_rd_off[wh*OFF_W+:OFF_W];
        end else begin
          if (ftq_fetch_acc[wh]) begin
            ftq_win_open_q[wh] <= 1'b0;
          end
          // The entry that opened the window retired, so every held entry is
          // younger than it.
          if ((ftq_rt_lanes[wh*2] &&
               (ftq_head_q[wh*IDX_W+:IDX_W] == ftq_win_idx_q[wh*IDX_W+:IDX_W])) ||
              (ftq_rt_lanes[wh*2+1] &&
               (ftq_head_nx[wh*IDX_W+:IDX_W] == ftq_win_idx_q[wh*IDX_W+:IDX_W]))) begin
            ftq_win_none_q[wh] <= 1'b1;
          end
        end
      end
    end
  end

endmodule
