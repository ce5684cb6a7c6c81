// =============================================================================
// akb_pipe.v
// Prediction pipeline control, P0 to P3
// =============================================================================

module akb_pipe #(
    // The FTQ split reaches this unit only through ftq_free and ftq_tail_idx.
    // verilator lint_off UNUSEDPARAM
    parameter integer FTQ_DEPTH = 48
    // verilator lint_on UNUSEDPARAM
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  1:0] ctl_level,
    input  wire         ctl_two_hart,
    input  wire         ctl_sweep,
    input  wire         ctl_drain,
    input  wire         ctl_hart_hold,
    input  wire [ 11:0] ftq_free,
    input  wire [ 11:0] ftq_tail_idx,
    input  wire [  1:0] ftq_rd_valid_rd,
    input  wire [ 93:0] ftq_rd_next_pc_rd,
    input  wire [  1:0] hist_repairing,
    input  wire         trn_level_high,
    input  wire         l0_hit_p0,
    input  wire [ 46:0] l0_next_pc_p0,
    input  wire         l0_hit_p1,
    input  wire         l0_s0_valid_p1,
    input  wire [  3:0] l0_s0_off_p1,
    input  wire         l0_s0_taken_p1,
    input  wire         l0_s1_valid_p1,
    input  wire [  3:0] l0_s1_off_p1,
    input  wire         l0_s1_taken_p1,
    input  wire [ 46:0] l0_s1_target_p1,
    input  wire         l0_hit_p3,
    input  wire [  4:0] l0_idx_p3,
    input  wire         btb_hit_p1,
    input  wire [  1:0] btb_way_p1,
    input  wire [  3:0] btb_valid_ways_p1,
    input  wire [ 63:0] btb_entry_p1,
    input  wire         btb_end_p1,
    input  wire         btb_s0_valid_p1,
    input  wire [  3:0] btb_s0_off_p1,
    input  wire [  1:0] btb_s0_ctr_p1,
    input  wire         btb_s0_cmp_p1,
    input  wire [ 46:0] btb_s0_target_p1,
    input  wire [  2:0] btb_s1_type_p1,
    input  wire [  3:0] btb_s1_off_p1,
    input  wire [  1:0] btb_s1_ctr_p1,
    input  wire         btb_s1_cmp_p1,
    input  wire [ 46:0] btb_s1_target_p1,
    input  wire [ 46:0] ras_top_p1,
    input  wire [  4:0] ras_ckpt_ptr_p3,
    input  wire [ 46:0] ras_ckpt_top_p3,
    input  wire [  1:0] bfn_dir_p3,
    input  wire [  3:0] bfn_src_p3,
    input  wire [  3:0] bfn_status_p3,
    input  wire [ 25:0] bfn_sum_p3,
    input  wire [  1:0] loop_hit_p3,
    input  wire [ 11:0] loop_id_p3,
    input  wire [  1:0] loop_dir_p3,
    input  wire         ind_hit_p3,
    input  wire [ 33:0] ind_entry_p3,
    input  wire [ 46:0] ind_target_p3,
    output wire         pipe_valid_p0,
    output wire         pipe_hart_p0,
    output wire [ 46:0] pipe_pc_p0,
    output wire         pipe_blank_p0,
    output reg          pipe_valid_p1,
    output reg          pipe_hart_p1,
    output reg  [ 46:0] pipe_pc_p1,
    output reg          pipe_blank_p1,
    output reg          pipe_valid_p2,
    output reg          pipe_hart_p2,
    output reg  [ 46:0] pipe_pc_p2,
    output reg          pipe_blank_p2,
    output reg          pipe_valid_p3,
    output reg          pipe_hart_p3,
    output reg  [ 46:0] pipe_pc_p3,
    output reg          pipe_blank_p3,
    output wire [  1:0] pipe_slot_valid_p1,
    output wire [  7:0] pipe_slot_off_p1,
    output wire [  5:0] pipe_slot_type_p1,
    output wire [  1:0] pipe_slot_cmp_p1,
    output wire [  1:0] pipe_reach_p1,
    output wire [  1:0] pipe_taken_p1,
    output wire         pipe_p1_override,
    output wire [  1:0] pipe_btb_dir_p3,
    output wire         pipe_p3_override,
    output wire [335:0] pipe_blk_p3,
    output wire         pipe_cmt_valid,
    output wire         pipe_cmt_hart,
    output wire [  5:0] pipe_cmt_idx,
    output wire [335:0] pipe_cmt_entry,
    output wire [ 93:0] pipe_cmt_target,
    output wire         pipe_nonblank_busy,
    output wire [ 15:0] pipe_events
);

  // The shared definitions hold far more than this module uses.
  // verilator lint_off UNUSEDPARAM
  `include "akb_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------
  wire [    AKB_PC_W-1:0] pipe_pred_p0;
  wire [AKB_REGION_W-1:0] pipe_seq_p0;
  // Read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  wire [   AKB_HARTS-1:0] pipe_pc_valid_p0;
  wire [   AKB_HARTS-1:0] pipe_first_p0;
  wire [   AKB_HARTS-1:0] pipe_eligible_p0;
  wire                    pipe_train_take_p0;
  // verilator lint_on UNUSEDSIGNAL
  wire                    pipe_train_lost_p0;

  reg  [    AKB_PC_W-1:0] pipe_pred_p1;
  reg  [AKB_REGION_W-1:0] pipe_seq_p1;
  wire                    pipe_end_p1;
  wire [             1:0] pipe_btb_dir_p1;
  wire [    AKB_PC_W-1:0] pipe_target0_p1;
  wire [    AKB_PC_W-1:0] pipe_target1_p1;
  wire [    AKB_PC_W-1:0] pipe_fall_p1;
  wire [    AKB_PC_W-1:0] pipe_next_pc_p1;

  wire [             1:0] pipe_slot_valid_p3;
  wire [             7:0] pipe_slot_off_p3;
  wire [             5:0] pipe_slot_type_p3;
  wire [             1:0] pipe_slot_cmp_p3;
  wire                    pipe_end_p3;
  wire [    AKB_PC_W-1:0] pipe_target0_p3;
  wire [    AKB_PC_W-1:0] pipe_target1_p3;
  wire [    AKB_PC_W-1:0] pipe_fall_p3;
  wire [    AKB_PC_W-1:0] pipe_p1_next_p3;
  wire [AKB_REGION_W-1:0] pipe_seq_p3;
  wire                    pipe_btb_hit_p3;
  wire [             1:0] pipe_btb_way_p3;
  wire [             3:0] pipe_btb_valid_ways_p3;
  wire [            63:0] pipe_btb_entry_p3;
  wire [             3:0] pipe_eq_p3;
  wire [             7:0] pipe_last_off_p3;
  wire [             1:0] pipe_cross_p3;
  wire [    AKB_PC_W-1:0] pipe_next_pc_p3;
  wire [  2*AKB_PC_W-1:0] pipe_target_p3;

  wire [   AKB_HARTS-1:0] pipe_park_valid;
  wire [   AKB_HARTS-1:0] pipe_park_ready;
  wire [   AKB_HARTS-1:0] pipe_park_nonblank;
  // Read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  wire [   AKB_HARTS-1:0] pipe_park_load;
  wire [   AKB_HARTS-1:0] pipe_park_commit;
  wire                    pipe_p3_commit;
  // verilator lint_on UNUSEDSIGNAL

  wire                    pipe_kill_p0;
  wire                    pipe_kill_p1;
  wire                    pipe_kill_p2;
  wire                    pipe_kill_p3;

  // ==========================================================================
  // P0 hart select and PC registers
  // ==========================================================================
  akb_pipe_select u_select (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_two_hart      (ctl_two_hart),
      .ctl_sweep         (ctl_sweep),
      .ctl_drain         (ctl_drain),
      .ctl_hart_hold     (ctl_hart_hold),
      .ftq_free          (ftq_free),
      .ftq_rd_valid_rd   (ftq_rd_valid_rd),
      .ftq_rd_next_pc_rd (ftq_rd_next_pc_rd),
      .hist_repairing    (hist_repairing),
      .trn_level_high    (trn_level_high),
      .l0_hit_p0         (l0_hit_p0),
      .l0_next_pc_p0     (l0_next_pc_p0),
      .pipe_valid_p1     (pipe_valid_p1),
      .pipe_hart_p1      (pipe_hart_p1),
      .pipe_valid_p2     (pipe_valid_p2),
      .pipe_hart_p2      (pipe_hart_p2),
      .pipe_valid_p3     (pipe_valid_p3),
      .pipe_hart_p3      (pipe_hart_p3),
      .pipe_p1_override  (pipe_p1_override),
      .pipe_next_pc_p1   (pipe_next_pc_p1),
      .pipe_p3_override  (pipe_p3_override),
      .pipe_next_pc_p3   (pipe_next_pc_p3),
      .pipe_park_valid   (pipe_park_valid),
      .pipe_park_ready   (pipe_park_ready),
      .pipe_valid_p0     (pipe_valid_p0),
      .pipe_hart_p0      (pipe_hart_p0),
      .pipe_pc_p0        (pipe_pc_p0),
      .pipe_blank_p0     (pipe_blank_p0),
      .pipe_pred_p0      (pipe_pred_p0),
      .pipe_seq_p0       (pipe_seq_p0),
      .pipe_pc_valid_p0  (pipe_pc_valid_p0),
      .pipe_first_p0     (pipe_first_p0),
      .pipe_eligible_p0  (pipe_eligible_p0),
      .pipe_train_take_p0(pipe_train_take_p0),
      .pipe_train_lost_p0(pipe_train_lost_p0)
  );

  // ==========================================================================
  // Stage registers and kills
  // ==========================================================================
  // A repair kills every stage of its hart, a P3 override P0 to P2 of its
  // hart, and a P1 override P0 of its hart.
  assign pipe_kill_p0 = ftq_rd_valid_rd[pipe_hart_p0]
                      | (pipe_p3_override & (pipe_hart_p3 == pipe_hart_p0))
                      | (pipe_p1_override & (pipe_hart_p1 == pipe_hart_p0));
  assign pipe_kill_p1 = ftq_rd_valid_rd[pipe_hart_p1]
                      | (pipe_p3_override & (pipe_hart_p3 == pipe_hart_p1));
  assign pipe_kill_p2 = ftq_rd_valid_rd[pipe_hart_p2]
                      | (pipe_p3_override & (pipe_hart_p3 == pipe_hart_p2));
  assign pipe_kill_p3 = ftq_rd_valid_rd[pipe_hart_p3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_p1 <= 1'b0;
      pipe_hart_p1  <= 1'b0;
      pipe_pc_p1    <= {AKB_PC_W{1'b0}};
      pipe_blank_p1 <= 1'b0;
      pipe_valid_p2 <= 1'b0;
      pipe_hart_p2  <= 1'b0;
      pipe_pc_p2    <= {AKB_PC_W{1'b0}};
      pipe_blank_p2 <= 1'b0;
      pipe_valid_p3 <= 1'b0;
      pipe_hart_p3  <= 1'b0;
      pipe_pc_p3    <= {AKB_PC_W{1'b0}};
      pipe_blank_p3 <= 1'b0;
    end else begin
      pipe_valid_p1 <= pipe_valid_p0 & ~pipe_kill_p0;
      pipe_hart_p1  <= pipe_hart_p0;
      pipe_pc_p1    <= pipe_pc_p0;
      pipe_blank_p1 <= pipe_blank_p0;
      pipe_valid_p2 <= pipe_valid_p1 & ~pipe_kill_p1;
      pipe_hart_p2  <= pipe_hart_p1;
      pipe_pc_p2    <= pipe_pc_p1;
      pipe_blank_p2 <= pipe_blank_p1;
      pipe_valid_p3 <= pipe_valid_p2 & ~pipe_kill_p2;
      pipe_hart_p3  <= pipe_hart_p2;
      pipe_pc_p3    <= pipe_pc_p2;
      pipe_blank_p3 <= pipe_blank_p2;
    end
  end

  always @(posedge clk) begin
    pipe_pred_p1 <= pipe_pred_p0;
    pipe_seq_p1  <= pipe_seq_p0;
  end

  // ==========================================================================
  // P1 decision
  // ==========================================================================
  akb_pipe_p1 u_p1 (
      .ctl_level         (ctl_level),
      .pipe_valid_p1     (pipe_valid_p1),
      .pipe_blank_p1     (pipe_blank_p1),
      .pipe_pc_p1        (pipe_pc_p1),
      .pipe_pred_p1      (pipe_pred_p1),
      .pipe_seq_p1       (pipe_seq_p1),
      .l0_hit_p1         (l0_hit_p1),
      .l0_s0_valid_p1    (l0_s0_valid_p1),
      .l0_s0_off_p1      (l0_s0_off_p1),
      .l0_s0_taken_p1    (l0_s0_taken_p1),
      .l0_s1_valid_p1    (l0_s1_valid_p1),
      .l0_s1_off_p1      (l0_s1_off_p1),
      .l0_s1_taken_p1    (l0_s1_taken_p1),
      .l0_s1_target_p1   (l0_s1_target_p1),
      .btb_hit_p1        (btb_hit_p1),
      .btb_end_p1        (btb_end_p1),
      .btb_s0_valid_p1   (btb_s0_valid_p1),
      .btb_s0_off_p1     (btb_s0_off_p1),
      .btb_s0_ctr_p1     (btb_s0_ctr_p1),
      .btb_s0_cmp_p1     (btb_s0_cmp_p1),
      .btb_s0_target_p1  (btb_s0_target_p1),
      .btb_s1_type_p1    (btb_s1_type_p1),
      .btb_s1_off_p1     (btb_s1_off_p1),
      .btb_s1_ctr_p1     (btb_s1_ctr_p1),
      .btb_s1_cmp_p1     (btb_s1_cmp_p1),
      .btb_s1_target_p1  (btb_s1_target_p1),
      .ras_top_p1        (ras_top_p1),
      .pipe_slot_valid_p1(pipe_slot_valid_p1),
      .pipe_slot_off_p1  (pipe_slot_off_p1),
      .pipe_slot_type_p1 (pipe_slot_type_p1),
      .pipe_slot_cmp_p1  (pipe_slot_cmp_p1),
      .pipe_reach_p1     (pipe_reach_p1),
      .pipe_taken_p1     (pipe_taken_p1),
      .pipe_end_p1       (pipe_end_p1),
      .pipe_btb_dir_p1   (pipe_btb_dir_p1),
      .pipe_target0_p1   (pipe_target0_p1),
      .pipe_target1_p1   (pipe_target1_p1),
      .pipe_fall_p1      (pipe_fall_p1),
      .pipe_next_pc_p1   (pipe_next_pc_p1),
      .pipe_p1_override  (pipe_p1_override)
  );

  // ==========================================================================
  // P2 and P3 block registers
  // ==========================================================================
  akb_pipe_p2 u_p2 (
      .clk                   (clk),
      .pipe_slot_valid_p1    (pipe_slot_valid_p1),
      .pipe_slot_off_p1      (pipe_slot_off_p1),
      .pipe_slot_type_p1     (pipe_slot_type_p1),
      .pipe_slot_cmp_p1      (pipe_slot_cmp_p1),
      .pipe_end_p1           (pipe_end_p1),
      .pipe_btb_dir_p1       (pipe_btb_dir_p1),
      .pipe_target0_p1       (pipe_target0_p1),
      .pipe_target1_p1       (pipe_target1_p1),
      .pipe_fall_p1          (pipe_fall_p1),
      .pipe_next_pc_p1       (pipe_next_pc_p1),
      .pipe_seq_p1           (pipe_seq_p1),
      .btb_hit_p1            (btb_hit_p1),
      .btb_way_p1            (btb_way_p1),
      .btb_valid_ways_p1     (btb_valid_ways_p1),
      .btb_entry_p1          (btb_entry_p1),
      .pipe_slot_valid_p3    (pipe_slot_valid_p3),
      .pipe_slot_off_p3      (pipe_slot_off_p3),
      .pipe_slot_type_p3     (pipe_slot_type_p3),
      .pipe_slot_cmp_p3      (pipe_slot_cmp_p3),
      .pipe_end_p3           (pipe_end_p3),
      .pipe_btb_dir_p3       (pipe_btb_dir_p3),
      .pipe_target0_p3       (pipe_target0_p3),
      .pipe_target1_p3       (pipe_target1_p3),
      .pipe_fall_p3          (pipe_fall_p3),
      .pipe_p1_next_p3       (pipe_p1_next_p3),
      .pipe_seq_p3           (pipe_seq_p3),
      .pipe_btb_hit_p3       (pipe_btb_hit_p3),
      .pipe_btb_way_p3       (pipe_btb_way_p3),
      .pipe_btb_valid_ways_p3(pipe_btb_valid_ways_p3),
      .pipe_btb_entry_p3     (pipe_btb_entry_p3),
      .pipe_eq_p3            (pipe_eq_p3),
      .pipe_last_off_p3      (pipe_last_off_p3),
      .pipe_cross_p3         (pipe_cross_p3)
  );

  // ==========================================================================
  // P3 decision and commit entry
  // ==========================================================================
  akb_pipe_p3 u_p3 (
      .pipe_valid_p3         (pipe_valid_p3),
      .pipe_blank_p3         (pipe_blank_p3),
      .pipe_pc_p3            (pipe_pc_p3),
      .pipe_slot_valid_p3    (pipe_slot_valid_p3),
      .pipe_slot_off_p3      (pipe_slot_off_p3),
      .pipe_slot_type_p3     (pipe_slot_type_p3),
      .pipe_slot_cmp_p3      (pipe_slot_cmp_p3),
      .pipe_end_p3           (pipe_end_p3),
      .pipe_target0_p3       (pipe_target0_p3),
      .pipe_target1_p3       (pipe_target1_p3),
      .pipe_fall_p3          (pipe_fall_p3),
      .pipe_p1_next_p3       (pipe_p1_next_p3),
      .pipe_seq_p3           (pipe_seq_p3),
      .pipe_btb_hit_p3       (pipe_btb_hit_p3),
      .pipe_btb_way_p3       (pipe_btb_way_p3),
      .pipe_btb_valid_ways_p3(pipe_btb_valid_ways_p3),
      .pipe_btb_entry_p3     (pipe_btb_entry_p3),
      .pipe_eq_p3            (pipe_eq_p3),
      .pipe_last_off_p3      (pipe_last_off_p3),
      .pipe_cross_p3         (pipe_cross_p3),
      .bfn_dir_p3            (bfn_dir_p3),
      .bfn_src_p3            (bfn_src_p3),
      .bfn_status_p3         (bfn_status_p3),
      .bfn_sum_p3            (bfn_sum_p3),
      .loop_hit_p3           (loop_hit_p3),
      .loop_id_p3            (loop_id_p3),
      .loop_dir_p3           (loop_dir_p3),
      .ind_hit_p3            (ind_hit_p3),
      .ind_entry_p3          (ind_entry_p3),
      .ind_target_p3         (ind_target_p3),
      .ras_ckpt_ptr_p3       (ras_ckpt_ptr_p3),
      .ras_ckpt_top_p3       (ras_ckpt_top_p3),
      .l0_hit_p3             (l0_hit_p3),
      .l0_idx_p3             (l0_idx_p3),
      .pipe_p3_override      (pipe_p3_override),
      .pipe_next_pc_p3       (pipe_next_pc_p3),
      .pipe_blk_p3           (pipe_blk_p3),
      .pipe_target_p3        (pipe_target_p3)
  );

  // ==========================================================================
  // Park registers and commit bus
  // ==========================================================================
  akb_pipe_park u_park (
      .clk               (clk),
      .rst_n             (rst_n),
      .ftq_free          (ftq_free),
      .ftq_tail_idx      (ftq_tail_idx),
      .ftq_rd_valid_rd   (ftq_rd_valid_rd),
      .pipe_valid_p3     (pipe_valid_p3),
      .pipe_hart_p3      (pipe_hart_p3),
      .pipe_blk_p3       (pipe_blk_p3),
      .pipe_target_p3    (pipe_target_p3),
      .pipe_park_valid   (pipe_park_valid),
      .pipe_park_ready   (pipe_park_ready),
      .pipe_park_nonblank(pipe_park_nonblank),
      .pipe_park_load    (pipe_park_load),
      .pipe_park_commit  (pipe_park_commit),
      .pipe_p3_commit    (pipe_p3_commit),
      .pipe_cmt_valid    (pipe_cmt_valid),
      .pipe_cmt_hart     (pipe_cmt_hart),
      .pipe_cmt_idx      (pipe_cmt_idx),
      .pipe_cmt_entry    (pipe_cmt_entry),
      .pipe_cmt_target   (pipe_cmt_target)
  );

  // ==========================================================================
  // Drain status and events
  // ==========================================================================
  reg     [AKB_EV_W-1:0] pipe_events_c;
  wire                   pipe_loop_src;
  integer                s;
  integer                base;
  reg                    pipe_loop_any;

  assign pipe_nonblank_busy = (pipe_valid_p1 & ~pipe_blank_p1)
                            | (pipe_valid_p2 & ~pipe_blank_p2)
                            | (pipe_valid_p3 & ~pipe_blank_p3)
                            | (|pipe_park_nonblank);

  always @(*) begin
    pipe_loop_any = 1'b0;
    for (s = 0; s < AKB_SLOTS; s = s + 1) begin
      base = AKB_CE_SLOT_LSB + s * AKB_CS_W;
      pipe_loop_any = pipe_loop_any
                    | (pipe_cmt_entry[base+AKB_CS_VALID_BIT]
                       & (pipe_cmt_entry[base+AKB_CS_TYPE_LSB+:3] == AKB_BR_COND)
                       & (pipe_cmt_entry[base+AKB_CS_SRC_LSB+:2] == AKB_SRC_LOOP));
    end
  end

  assign pipe_loop_src = pipe_cmt_valid & pipe_loop_any;

  // Override events count only overrides whose block survives the cycle.
  always @(*) begin
    pipe_events_c = {AKB_EV_W{1'b0}};
    pipe_events_c[AKB_EV_P1_OVERRIDE] = pipe_p1_override & ~pipe_kill_p1;
    pipe_events_c[AKB_EV_P3_OVERRIDE] = pipe_p3_override & ~pipe_kill_p3;
    pipe_events_c[AKB_EV_TRAIN_SLOT] = pipe_train_lost_p0;
    pipe_events_c[AKB_EV_BLANK] = pipe_valid_p0 & pipe_blank_p0;
    pipe_events_c[AKB_EV_L0_HIT] = pipe_valid_p0 & ~pipe_blank_p0 & l0_hit_p0;
    pipe_events_c[AKB_EV_LOOP_OVERRIDE] = pipe_loop_src;
    pipe_events_c[AKB_EV_IND_HIT] = pipe_cmt_valid & pipe_cmt_entry[AKB_CE_IHIT_BIT];
  end

  assign pipe_events = pipe_events_c;

endmodule
