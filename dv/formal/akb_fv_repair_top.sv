// =============================================================================
// akb_fv_repair_top.sv
// Repair proof on the history unit and return stack
// =============================================================================

module akb_fv_repair_top #(
    parameter int FTQ_DEPTH     = 4,
    parameter int RS_DEPTH      = 4,
    parameter int SNAP_INTERVAL = 2,
    parameter int RAS_DEPTH     = 4,
    parameter int WATCH_LOOP    = 37,
    parameter bit [3:0] CHECK_MASK = 4'b1111
) (
    input logic        clk,
    input logic        rst_n,
    input logic        ctl_two_hart,

    // Pair entering P1, lane l at field l
    input logic [ 1:0] in_p1_valid,
    input logic        in_p1_hart,
    input logic [93:0] in_p1_pc,
    input logic        in_p1_blank,
    input logic [ 3:0] in_p1_slot_valid,
    input logic [15:0] in_p1_slot_off,
    input logic [ 5:0] in_p1_s1_type,
    input logic [ 3:0] in_p1_cmp,
    input logic [ 3:0] in_p1_dir,
    input logic [ 7:0] in_p1_status,
    input logic        in_p1_disc_b,

    // Final prediction in P3
    input logic [ 3:0] in_p3_dir,
    input logic [ 1:0] in_p3_extra,
    input logic [ 3:0] in_p3_lhit,
    input logic [ 3:0] in_p3_ldir,
    input logic [23:0] in_p3_lid,

    // Accepted redirects, hart h at field h
    input logic [ 1:0] in_rd_valid,
    input logic [ 1:0] in_rd_all,
    input logic [11:0] in_rd_idx,
    input logic [ 7:0] in_rd_off,
    input logic [ 1:0] in_rd_taken,
    input logic [ 5:0] in_rd_type,
    input logic [ 1:0] in_rd_cmp,

    // Retire of the head, or of the head and the entry after it
    input logic [ 1:0] in_rt_valid,
    input logic        in_rt_hart,
    input logic [ 7:0] in_rt_outcome
);

  `include "akb_defs.vh"
  `include "akb_hash.vh"
  `include "akb_fv_model.svh"

  localparam int HALF = FTQ_DEPTH / 2;

  logic [  1:0] hist_repairing;
  logic [ 11:0] env_head;
  logic [ 11:0] env_tail;
  logic [  7:0] env_count;
  logic [  9:0] ras_ckpt_ptr_p3;
  logic [ 93:0] ras_ckpt_top_p3;

  function automatic logic [5:0] ring_next(input int hart, input logic [5:0] idx);
    logic [5:0] base;
    logic [5:0] size;
    base = (ctl_two_hart && hart == 1) ? 6'(HALF) : 6'd0;
    size = ctl_two_hart ? 6'(HALF) : 6'(FTQ_DEPTH);
    return (idx + 6'd1 == base + size) ? base : idx + 6'd1;
  endfunction

  // ==========================================================================
  // Pipeline stand-in
  // ==========================================================================

  typedef struct packed {
    logic        blank;
    logic [46:0] pc;
    logic [ 1:0] valid;
    logic [ 7:0] off;
    logic [ 5:0] btype;
    logic [ 1:0] cmp;
    logic [ 1:0] reach;
    logic [ 1:0] taken;
    logic [ 3:0] status;
  } blk_t;

  blk_t       blk_p1[2];
  blk_t       blk_p2_q[2];
  blk_t       blk_p3_q[2];
  logic       hart_p2_q;
  logic       hart_p3_q;
  logic [1:0] valid_p2_q;
  logic [1:0] valid_p3_q;
  logic [1:0] reach_p3[2];
  logic [1:0] taken_p3[2];
  logic [1:0] fail_p3;
  logic       fail_a_p3;
  logic       override_p3;
  logic       kill_p1;
  logic       kill_p2;
  logic [1:0] live_p1;
  logic [1:0] cmt_valid;
  logic [CE_W-1:0] blk_entry_p3[2];
  logic [2*CE_W-1:0] blk_p3;
  logic [2*CE_W-1:0] cmt_entry;
  logic [11:0] cmt_idx;

  // Slot 0 holds only conditional branches, and non-conditional slots are taken
  for (genvar lane = 0; lane < 2; lane++) begin : g_p1
    logic [1:0] dir;

    always_comb begin
      blk_p1[lane]       = '0;
      blk_p1[lane].blank = in_p1_blank;
      blk_p1[lane].pc    = in_p1_pc[lane*47+:47];
      blk_p1[lane].valid = in_p1_blank ? 2'b00 : in_p1_slot_valid[lane*2+:2];
      for (int slot = 0; slot < 2; slot++) begin
        if (blk_p1[lane].valid[slot]) begin
          blk_p1[lane].off[slot*4+:4]    = in_p1_slot_off[(lane*2+slot)*4+:4];
          blk_p1[lane].btype[slot*3+:3]  = (slot == 0) ? AKB_BR_COND : in_p1_s1_type[lane*3+:3];
          blk_p1[lane].cmp[slot]         = in_p1_cmp[lane*2+slot];
          blk_p1[lane].status[slot*2+:2] = in_p1_status[(lane*2+slot)*2+:2];
        end
      end
      dir[0] = in_p1_dir[lane*2];
      dir[1] = (blk_p1[lane].btype[5:3] == AKB_BR_COND) ? in_p1_dir[lane*2+1] : 1'b1;
      blk_p1[lane].reach[0] = blk_p1[lane].valid[0];
      blk_p1[lane].taken[0] = blk_p1[lane].reach[0] && dir[0];
      blk_p1[lane].reach[1] = blk_p1[lane].valid[1] && !blk_p1[lane].taken[0];
      blk_p1[lane].taken[1] = blk_p1[lane].reach[1] && dir[1];
    end
  end

  // Final directions and the P3 check of each block
  for (genvar lane = 0; lane < 2; lane++) begin : g_p3
    logic [1:0] dir;

    always_comb begin
      dir[0]               = in_p3_dir[lane*2];
      dir[1]               = (blk_p3_q[lane].btype[5:3] == AKB_BR_COND) ? in_p3_dir[lane*2+1] : 1'b1;
      reach_p3[lane][0]    = blk_p3_q[lane].valid[0];
      taken_p3[lane][0]    = reach_p3[lane][0] && dir[0];
      reach_p3[lane][1]    = blk_p3_q[lane].valid[1] && !taken_p3[lane][0];
      taken_p3[lane][1]    = reach_p3[lane][1] && dir[1];
    end

    assign fail_p3[lane] = valid_p3_q[lane] && !blk_p3_q[lane].blank
                           && (in_p3_extra[lane] || reach_p3[lane] != blk_p3_q[lane].reach
                               || taken_p3[lane] != blk_p3_q[lane].taken);
  end

  // P3 takes the first failing block. A failing A commits alone.
  assign fail_a_p3   = fail_p3[0];
  assign override_p3 = |fail_p3;

  // A redirect kills every stage of its hart, and a P3 override the younger
  // stages of its hart. B of a P1 override at A makes no P1 update.
  assign kill_p1    = in_rd_valid[in_p1_hart] || (override_p3 && hart_p3_q == in_p1_hart);
  assign kill_p2    = in_rd_valid[hart_p2_q] || (override_p3 && hart_p3_q == hart_p2_q);
  assign live_p1    = kill_p1 ? 2'b00 : {in_p1_valid[1] && !in_p1_disc_b, in_p1_valid[0]};
  assign cmt_valid  = in_rd_valid[hart_p3_q] ? 2'b00 : (valid_p3_q & {!fail_a_p3, 1'b1});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p2_q <= 2'b00;
      valid_p3_q <= 2'b00;
      hart_p2_q  <= 1'b0;
      hart_p3_q  <= 1'b0;
      blk_p2_q   <= '{default: '0};
      blk_p3_q   <= '{default: '0};
    end else begin
      valid_p2_q <= live_p1;
      valid_p3_q <= kill_p2 ? 2'b00 : valid_p2_q;
      hart_p2_q  <= in_p1_hart;
      hart_p3_q  <= hart_p2_q;
      blk_p2_q   <= blk_p1;
      blk_p3_q   <= blk_p2_q;
    end
  end

  // Commit entries of the P3 pair
  for (genvar lane = 0; lane < 2; lane++) begin : g_entry
    always_comb begin
      logic [CS_W-1:0] slot;
      blk_entry_p3[lane] = '0;
      blk_entry_p3[lane][AKB_CE_BLANK_BIT] = blk_p3_q[lane].blank;
      blk_entry_p3[lane][AKB_CE_PC_LSB+:PC_W] = blk_p3_q[lane].pc;
      blk_entry_p3[lane][AKB_CE_END_LSB+:4] = 4'd15;
      blk_entry_p3[lane][AKB_CE_RPTR_LSB+:5] = ras_ckpt_ptr_p3[lane*5+:5];
      blk_entry_p3[lane][AKB_CE_RTOP_LSB+:PC_W] = ras_ckpt_top_p3[lane*47+:47];
      for (int index = 0; index < 2; index++) begin
        slot = '0;
        if (blk_p3_q[lane].valid[index]) begin
          slot[AKB_CS_VALID_BIT] = 1'b1;
          slot[AKB_CS_REACH_BIT] = reach_p3[lane][index];
          slot[AKB_CS_TAKEN_BIT] = taken_p3[lane][index];
          slot[AKB_CS_CMP_BIT] = blk_p3_q[lane].cmp[index];
          slot[AKB_CS_OFF_LSB+:4] = blk_p3_q[lane].off[index*4+:4];
          slot[AKB_CS_TYPE_LSB+:3] = blk_p3_q[lane].btype[index*3+:3];
          slot[AKB_CS_STAT_LSB+:2] = blk_p3_q[lane].status[index*2+:2];
          if (blk_p3_q[lane].btype[index*3+:3] == AKB_BR_COND) begin
            slot[AKB_CS_LHIT_BIT] = in_p3_lhit[lane*2+index];
            slot[AKB_CS_LDIR_BIT] = in_p3_lhit[lane*2+index] && in_p3_ldir[lane*2+index];
            slot[AKB_CS_LID_LSB+:6] = in_p3_lhit[lane*2+index] ? in_p3_lid[(lane*2+index)*6+:6] : 6'd0;
          end
        end
        blk_entry_p3[lane][AKB_CE_SLOT_LSB+index*CS_W+:CS_W] = slot;
      end
    end
  end

  assign blk_p3    = {blk_entry_p3[1], blk_entry_p3[0]};
  assign cmt_entry = {cmt_valid[1] ? blk_entry_p3[1] : {CE_W{1'b0}}, blk_entry_p3[0]};
  assign cmt_idx   = {ring_next(hart_p3_q, env_tail[hart_p3_q*6+:6]), env_tail[hart_p3_q*6+:6]};

  // ==========================================================================
  // FTQ stand-in
  // ==========================================================================

  logic [CE_W-1:0] rec_q[FTQ_DEPTH];
  logic [     3:0] lim_q[FTQ_DEPTH];
  logic [     1:0] rd_ckpt_valid;
  logic [     9:0] rd_ras_ptr;
  logic [    93:0] rd_ras_top;
  logic [     3:0] rd_ras_op;
  logic [    93:0] rd_ras_push;
  logic [CE_W-1:0] rd_fixed[2];
  logic [     5:0] rt_idx[2];
  logic [    11:0] rt_idx_bus;
  logic [2*CE_W-1:0] rt_entry;
  logic [     5:0] rt_head_next[2];
  logic [     3:0] rt_count_next[2];
  logic [     1:0] rt_n;
  logic [     3:0] cmt_lim[2];

  // Last offset of a block, at its first taken slot
  for (genvar lane = 0; lane < 2; lane++) begin : g_lim
    always_comb begin
      cmt_lim[lane] = 4'd15;
      if (blk_entry_p3[lane][AKB_CE_SLOT_LSB+CS_W+AKB_CS_TAKEN_BIT])
        cmt_lim[lane] = blk_entry_p3[lane][AKB_CE_SLOT_LSB+CS_W+AKB_CS_OFF_LSB+:4];
      if (blk_entry_p3[lane][AKB_CE_SLOT_LSB+AKB_CS_TAKEN_BIT])
        cmt_lim[lane] = blk_entry_p3[lane][AKB_CE_SLOT_LSB+AKB_CS_OFF_LSB+:4];
    end
  end

  assign rt_idx[0]  = env_head[in_rt_hart*6+:6];
  assign rt_idx[1]  = ring_next(in_rt_hart, rt_idx[0]);
  assign rt_idx_bus = {in_rt_valid[1] ? rt_idx[1] : 6'd0, rt_idx[0]};
  assign rt_entry   = {in_rt_valid[1] ? rec_q[rt_idx[1]] : {CE_W{1'b0}}, rec_q[rt_idx[0]]};
  assign rt_n       = 2'(in_rt_valid[0]) + 2'(in_rt_valid[1]);

  logic [FTQ_DEPTH*CE_W-1:0] records;

  for (genvar entry = 0; entry < FTQ_DEPTH; entry++) begin : g_records
    assign records[entry*CE_W+:CE_W] = rec_q[entry];
  end

  for (genvar hart = 0; hart < 2; hart++) begin : g_rd
    logic [5:0] idx;
    logic [3:0] off;
    logic [2:0] btype;
    logic [1:0] retired;

    assign idx     = in_rd_idx[hart*6+:6];
    assign off     = in_rd_off[hart*4+:4];
    assign btype   = in_rd_type[hart*3+:3];
    assign retired = (in_rt_hart == hart) ? rt_n : 2'd0;

    // Oldest entry and occupancy after a retire in the same cycle
    assign rt_head_next[hart]  = (retired == 2'd2) ? ring_next(hart, ring_next(hart, env_head[hart*6+:6]))
                               : (retired == 2'd1) ? ring_next(hart, env_head[hart*6+:6]) : env_head[hart*6+:6];
    assign rt_count_next[hart] = env_count[hart*4+:4] - 4'(retired);

    assign rd_fixed[hart] = ce_correct(rec_q[idx], off, btype, in_rd_taken[hart]);

    always_comb begin
      rd_ckpt_valid[hart]      = 1'b1;
      rd_ras_ptr[hart*5+:5]    = rec_q[idx][AKB_CE_RPTR_LSB+:5];
      rd_ras_top[hart*47+:47]  = rec_q[idx][AKB_CE_RTOP_LSB+:PC_W];
      rd_ras_op[hart*2+:2]     = RAS_NONE;
      rd_ras_push[hart*47+:47] = ret_addr(ce_pc(rec_q[idx]), off, in_rd_cmp[hart]);
      if (in_rd_all[hart]) begin
        rd_ckpt_valid[hart]     = rt_count_next[hart] != 4'd0;
        rd_ras_ptr[hart*5+:5]   = rec_q[rt_head_next[hart]][AKB_CE_RPTR_LSB+:5];
        rd_ras_top[hart*47+:47] = rec_q[rt_head_next[hart]][AKB_CE_RTOP_LSB+:PC_W];
      end else if (in_rd_taken[hart] && (btype == AKB_BR_CALL || btype == AKB_BR_ICALL)) begin
        rd_ras_op[hart*2+:2] = RAS_PUSH;
      end else if (in_rd_taken[hart] && btype == AKB_BR_RET) begin
        rd_ras_op[hart*2+:2] = RAS_POP;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (cmt_valid[lane]) begin
        rec_q[cmt_idx[lane*6+:6]] <= blk_entry_p3[lane];
        lim_q[cmt_idx[lane*6+:6]] <= cmt_lim[lane];
      end
    end
    for (int hart = 0; hart < 2; hart++) begin
      if (rst_n && in_rd_valid[hart] && !in_rd_all[hart]) begin
        rec_q[in_rd_idx[hart*6+:6]] <= rd_fixed[hart];
        lim_q[in_rd_idx[hart*6+:6]] <= in_rd_off[hart*4+:4];
      end
    end
  end

  // ==========================================================================
  // Units
  // ==========================================================================

  akb_hist #(
      .FTQ_DEPTH    (FTQ_DEPTH),
      .RS_DEPTH     (RS_DEPTH),
      .SNAP_INTERVAL(SNAP_INTERVAL)
  ) u_hist (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_key0          (32'd0),
      .ctl_key1          (32'd0),
      .pipe_valid_p1     (in_p1_valid),
      .pipe_hart_p1      (in_p1_hart),
      .pipe_pc_p1        ({blk_p1[1].pc, blk_p1[0].pc}),
      .pipe_blank_p1     (in_p1_blank),
      .pipe_slot_valid_p1({blk_p1[1].valid, blk_p1[0].valid}),
      .pipe_slot_off_p1  ({blk_p1[1].off, blk_p1[0].off}),
      .pipe_slot_type_p1 ({blk_p1[1].btype, blk_p1[0].btype}),
      .pipe_reach_p1     ({blk_p1[1].reach, blk_p1[0].reach}),
      .pipe_taken_p1     ({blk_p1[1].taken, blk_p1[0].taken}),
      .pipe_p1_disc_b    (in_p1_disc_b),
      .bfn_status_p1     ({blk_p1[1].status, blk_p1[0].status}),
      .loop_id_p2        ('0),
      .pipe_hart_p3      (hart_p3_q),
      .pipe_p3_override  (override_p3),
      .pipe_blk_p3       (blk_p3),
      .pipe_park_valid   (2'b00),
      .pipe_park_load    (2'b00),
      .pipe_cmt_valid    (cmt_valid),
      .pipe_cmt_hart     (hart_p3_q),
      .pipe_cmt_idx      (cmt_idx),
      .pipe_cmt_entry    (cmt_entry),
      .ftq_head_idx      (env_head),
      .ftq_rd_valid_rd   (in_rd_valid),
      .ftq_rd_all_rd     (in_rd_all),
      .ftq_rd_idx_rd     (in_rd_idx),
      .ftq_rd_off_rd     (in_rd_off),
      .ftq_rd_taken_rd   (in_rd_taken),
      .ftq_rd_type_rd    (in_rd_type),
      .ftq_rt_valid      (in_rt_valid),
      .ftq_rt_hart       (in_rt_hart),
      .ftq_rt_idx        (rt_idx_bus),
      .ftq_rt_outcome    (in_rt_outcome),
      .ftq_rt_entry      (rt_entry),
      .hist_w1d_row_p1   (),
      .hist_rs_valid_p1  (),
      .hist_rs_out_p1    (),
      .hist_ghist_p1     (),
      .hist_path_p1      (),
      .hist_sc_short_p1  (),
      .hist_sc_long_p1   (),
      .hist_loop_cnt_p2  (),
      .hist_repairing    (hist_repairing),
      .hist_w1d_row_rt   (),
      .hist_rs_valid_rt  (),
      .hist_rs_out_rt    (),
      .hist_ghist_rt     (),
      .hist_path_rt      (),
      .hist_loop_cnt_rt  (),
      .hist_sc_short_rt  (),
      .hist_sc_long_rt   (),
      .hist_events       ()
  );

  akb_ras #(
      .RAS_DEPTH(RAS_DEPTH)
  ) u_ras (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pipe_valid_p1       (in_p1_valid),
      .pipe_hart_p1        (in_p1_hart),
      .pipe_pc_p1          ({blk_p1[1].pc, blk_p1[0].pc}),
      .pipe_blank_p1       (in_p1_blank),
      .pipe_slot_valid_p1  ({blk_p1[1].valid, blk_p1[0].valid}),
      .pipe_slot_off_p1    ({blk_p1[1].off, blk_p1[0].off}),
      .pipe_slot_type_p1   ({blk_p1[1].btype, blk_p1[0].btype}),
      .pipe_slot_cmp_p1    ({blk_p1[1].cmp, blk_p1[0].cmp}),
      .pipe_reach_p1       ({blk_p1[1].reach, blk_p1[0].reach}),
      .pipe_taken_p1       ({blk_p1[1].taken, blk_p1[0].taken}),
      .pipe_p1_disc_b      (in_p1_disc_b),
      .pipe_valid_p2       (valid_p2_q),
      .pipe_hart_p2        (hart_p2_q),
      .pipe_valid_p3       (valid_p3_q),
      .pipe_hart_p3        (hart_p3_q),
      .pipe_p3_override    (override_p3),
      .pipe_blk_p3         (blk_p3),
      .pipe_cmt_valid      (cmt_valid),
      .ftq_rd_valid_rd     (in_rd_valid),
      .ftq_rd_all_rd       (in_rd_all),
      .ftq_rd_ckpt_valid_rd(rd_ckpt_valid),
      .ftq_rd_ras_ptr_rd   (rd_ras_ptr),
      .ftq_rd_ras_top_rd   (rd_ras_top),
      .ftq_rd_ras_op_rd    (rd_ras_op),
      .ftq_rd_ras_push_rd  (rd_ras_push),
      .ras_top_p1          (),
      .ras_next_p1         (),
      .ras_ckpt_ptr_p3     (ras_ckpt_ptr_p3),
      .ras_ckpt_top_p3     (ras_ckpt_top_p3)
  );

  // ==========================================================================
  // Input rules
  // ==========================================================================

  akb_fv_hist_env #(
      .FTQ_DEPTH(FTQ_DEPTH)
  ) u_env (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctl_two_hart    (ctl_two_hart),
      .pipe_valid_p1   (in_p1_valid),
      .pipe_hart_p1    (in_p1_hart),
      .pipe_hart_p3    (hart_p3_q),
      .pipe_p3_override(override_p3),
      .pipe_cmt_valid  (cmt_valid),
      .pipe_cmt_hart   (hart_p3_q),
      .pipe_cmt_idx    (cmt_idx),
      .ftq_head_idx    (env_head),
      .ftq_rd_valid_rd (in_rd_valid),
      .ftq_rd_all_rd   (in_rd_all),
      .ftq_rd_idx_rd   (in_rd_idx),
      .ftq_rt_valid    (in_rt_valid),
      .ftq_rt_hart     (in_rt_hart),
      .ftq_rt_idx      (rt_idx_bus),
      .hist_repairing  (hist_repairing),
      .env_head        (env_head),
      .env_tail        (env_tail),
      .env_count       (env_count)
  );

  // P0 of a hart is killed by its P1 and P3 overrides
  logic [1:0] override_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) override_q <= 2'b00;
    else override_q <= {override_p3 && hart_p3_q, override_p3 && !hart_p3_q}
                     | {in_p1_valid[0] && in_p1_disc_b && in_p1_hart, in_p1_valid[0] && in_p1_disc_b && !in_p1_hart};
  end

  for (genvar hart = 0; hart < 2; hart++) begin : g_rule
    logic [3:0] inflight;
    logic [3:0] size;
    logic [5:0] rd_entry;

    assign inflight = ((hart_p2_q == hart) ? 4'(valid_p2_q[0]) + 4'(valid_p2_q[1]) : 4'd0)
                    + ((hart_p3_q == hart) ? 4'(valid_p3_q[0]) + 4'(valid_p3_q[1]) : 4'd0);
    assign size     = ctl_two_hart ? 4'(HALF) : 4'(FTQ_DEPTH);
    assign rd_entry = in_rd_idx[hart*6+:6];

    always @(posedge clk) begin
      if (rst_n) begin
        // P0 issues after the override that killed it and only with credit
        // for its FTQ entries, so every block that survives P3 commits.
        if (in_p1_valid[0] && in_p1_hart == hart) begin
          asm_p1_override : assume (!override_q[hart]);
          asm_p1_credit : assume (env_count[hart*4+:4] + inflight + 4'(in_p1_valid[0]) + 4'(in_p1_valid[1]) <= size);
        end

        // Redirect fields. A non-conditional branch is taken, a no-branch
        // redirect is not, and the offset lies inside the block.
        if (in_rd_valid[hart] && !in_rd_all[hart]) begin
          asm_rd_type : assume (in_rd_type[hart*3+:3] != AKB_RD_FLUSH_ALL);
          asm_rd_taken : assume (
              (in_rd_type[hart*3+:3] == AKB_RD_FLUSH) ? !in_rd_taken[hart]
              : (in_rd_type[hart*3+:3] == AKB_BR_COND) || in_rd_taken[hart]);
          asm_rd_off : assume (in_rd_off[hart*4+:4] <= lim_q[rd_entry]);
        end
      end
    end
  end

  // A pair records at most one hit per loop entry, as the first-hit filter
  // of the loop unit gives it
  for (genvar first = 0; first < 4; first++) begin : g_one_hit
    for (genvar second = first + 1; second < 4; second++) begin : g_later
      logic [CS_W-1:0] slot_first;
      logic [CS_W-1:0] slot_second;

      assign slot_first  = blk_entry_p3[first/2][AKB_CE_SLOT_LSB+(first%2)*CS_W+:CS_W];
      assign slot_second = blk_entry_p3[second/2][AKB_CE_SLOT_LSB+(second%2)*CS_W+:CS_W];

      always @(posedge clk) begin
        if (rst_n)
          asm_one_hit : assume (!(slot_first[AKB_CS_LHIT_BIT] && slot_second[AKB_CS_LHIT_BIT]
                                  && slot_first[AKB_CS_LID_LSB+:6] == slot_second[AKB_CS_LID_LSB+:6]));
      end
    end
  end

  // B's P1 discard needs B
  always @(posedge clk) begin
    if (rst_n) asm_disc_b : assume (!in_p1_disc_b || in_p1_valid[1]);
  end

  // Retire outcomes as the back end reports them for the entries as corrected
  for (genvar index = 0; index < 4; index++) begin : g_outcome
    logic [CS_W-1:0] slot;
    logic [     1:0] out;

    assign slot = ce_slot(rt_entry[(index/2)*CE_W+:CE_W], index % 2);
    assign out  = in_rt_outcome[index*2+:2];

    always @(posedge clk) begin
      if (rst_n && in_rt_valid[index/2]) begin
        if (!slot[AKB_CS_REACH_BIT]) asm_rt_unreached : assume (out == AKB_OUT_UNREACHED);
        else if (slot[AKB_CS_TAKEN_BIT]) asm_rt_taken : assume (out == AKB_OUT_TAKEN);
        else asm_rt_not_taken : assume (out == AKB_OUT_NOT_TAKEN || out == AKB_OUT_NOT_BRANCH);
      end
    end
  end

  // Slot layout of each P1 block
  for (genvar index = 0; index < 4; index++) begin : g_slot
    always @(posedge clk) begin
      if (rst_n && in_p1_valid[index/2] && !in_p1_blank && in_p1_slot_valid[index])
        asm_p1_start : assume (in_p1_slot_off[index*4+:4] >= in_p1_pc[(index/2)*47+:4]);
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_layout
    always @(posedge clk) begin
      if (rst_n && in_p1_valid[lane] && !in_p1_blank) begin
        if (in_p1_slot_valid[lane*2+1])
          asm_p1_type : assume (in_p1_s1_type[lane*3+:3] != AKB_BR_NONE && in_p1_s1_type[lane*3+:3] != 3'd7);
        if (&in_p1_slot_valid[lane*2+:2])
          asm_p1_order : assume (in_p1_slot_off[lane*8+:4] < in_p1_slot_off[lane*8+4+:4]);
      end
    end
  end

  // ==========================================================================
  // Committed path
  // ==========================================================================

  akb_fv_repair_prop #(
      .FTQ_DEPTH    (FTQ_DEPTH),
      .RS_DEPTH     (RS_DEPTH),
      .SNAP_INTERVAL(SNAP_INTERVAL),
      .RAS_DEPTH    (RAS_DEPTH),
      .WATCH_LOOP   (WATCH_LOOP),
      .CHECK_MASK   (CHECK_MASK)
  ) u_prop (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctl_two_hart    (ctl_two_hart),
      .p1_valid        (in_p1_valid),
      .p1_live         (live_p1),
      .p1_hart         (in_p1_hart),
      .p1_blank        (in_p1_blank),
      .p1_pc           ({blk_p1[1].pc, blk_p1[0].pc}),
      .p1_off1         ({blk_p1[1].off[7:4], blk_p1[0].off[7:4]}),
      .p1_type1        ({blk_p1[1].btype[5:3], blk_p1[0].btype[5:3]}),
      .p1_cmp1         ({blk_p1[1].cmp[1], blk_p1[0].cmp[1]}),
      .p1_reach1       ({blk_p1[1].reach[1], blk_p1[0].reach[1]}),
      .p1_taken1       ({blk_p1[1].taken[1], blk_p1[0].taken[1]}),
      .valid_p2        (valid_p2_q),
      .hart_p2         (hart_p2_q),
      .valid_p3        (valid_p3_q),
      .hart_p3         (hart_p3_q),
      .override_p3     (override_p3),
      .entry_p3        (blk_p3),
      .cmt_valid       (cmt_valid),
      .cmt_idx         (cmt_idx),
      .env_head        (env_head),
      .env_count       (env_count),
      .records         (records),
      .rd_valid        (in_rd_valid),
      .rd_all          (in_rd_all),
      .rd_idx          (in_rd_idx),
      .rd_fixed0       (rd_fixed[0]),
      .rd_fixed1       (rd_fixed[1]),
      .rd_ras_op       (rd_ras_op),
      .rd_ras_push     (rd_ras_push),
      .rt_valid        (in_rt_valid),
      .rt_hart         (in_rt_hart),
      .rt_outcome      (in_rt_outcome),
      .rt_entry        (rt_entry),
      .hist_repairing  (hist_repairing),
      .hist_spec_q     (u_hist.hist_spec_q),
      .hist_final_q    (u_hist.hist_final_q),
      .hist_rep_q      (u_hist.hist_rep_q),
      .hist_final_cnt_q(u_hist.hist_final_cnt_q),
      .hist_rep_cnt_q  (u_hist.hist_rep_cnt_q),
      .ras_ptr_q       (u_ras.ras_ptr_q),
      .ras_stack_q     (u_ras.ras_stack_q)
  );

endmodule
