// =============================================================================
// akb_pipe.v
// Prediction pipeline control for pairs, P0 to P3
// =============================================================================

module akb_pipe #(
    parameter integer FTQ_DEPTH = 48
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  1:0] ctl_level,
    input  wire         ctl_two_hart,
    input  wire         ctl_sweep,
    input  wire         ctl_drain,
    input  wire         ctl_hart_hold,
    input  wire [ 11:0] ftq_free,
    input  wire [ 35:0] ftq_free_cmt_n,
    input  wire [ 11:0] ftq_tail_idx,
    input  wire [  1:0] ftq_rd_valid_rd,
    input  wire [ 93:0] ftq_rd_next_pc_rd,
    input  wire [  1:0] ftq_rd_exe_rd,
    input  wire [  1:0] hist_repairing,
    input  wire         trn_level_high,
    input  wire [  1:0] l0_hit_p0,
    input  wire [ 93:0] l0_next_pc_p0,
    input  wire [  1:0] l0_an_valid_p0,
    input  wire [ 93:0] l0_an_pc_p0,
    input  wire         l0_a_leave_p0,
    input  wire [  1:0] l0_hit_p1,
    input  wire [  1:0] l0_s0_valid_p1,
    input  wire [  7:0] l0_s0_off_p1,
    input  wire [  1:0] l0_s0_taken_p1,
    input  wire [  1:0] l0_s1_valid_p1,
    input  wire [  7:0] l0_s1_off_p1,
    input  wire [  1:0] l0_s1_taken_p1,
    input  wire [ 93:0] l0_s1_target_p1,
    input  wire [  1:0] l0_hit_p3,
    input  wire [  9:0] l0_idx_p3,
    input  wire [  1:0] btb_hit_p1,
    input  wire [  3:0] btb_way_p1,
    input  wire [  7:0] btb_valid_ways_p1,
    input  wire [127:0] btb_entry_p1,
    input  wire [  1:0] btb_end_p1,
    input  wire [  1:0] btb_s0_valid_p1,
    input  wire [  7:0] btb_s0_off_p1,
    input  wire [  3:0] btb_s0_ctr_p1,
    input  wire [  1:0] btb_s0_cmp_p1,
    input  wire [ 93:0] btb_s0_target_p1,
    input  wire [  5:0] btb_s1_type_p1,
    input  wire [  7:0] btb_s1_off_p1,
    input  wire [  3:0] btb_s1_ctr_p1,
    input  wire [  1:0] btb_s1_cmp_p1,
    input  wire [ 93:0] btb_s1_target_p1,
    input  wire [  1:0] btb_s0_eq_p1,
    input  wire [  1:0] btb_s1_eq_p1,
    input  wire         btb_s0_eq_b_p1,
    input  wire         btb_s1_eq_b_p1,
    input  wire [ 46:0] ras_top_p1,
    input  wire [ 46:0] ras_next_p1,
    input  wire [  9:0] ras_ckpt_ptr_p3,
    input  wire [ 93:0] ras_ckpt_top_p3,
    input  wire [  3:0] bfn_dir_p3,
    input  wire [  7:0] bfn_src_p3,
    input  wire [  7:0] bfn_status_p3,
    input  wire [ 51:0] bfn_sum_p3,
    input  wire [  3:0] bfn_scs_p3,
    input  wire [  3:0] bfn_scc_p3,
    input  wire [  3:0] bfn_scf_p3,
    input  wire [  3:0] loop_hit_p3,
    input  wire [ 23:0] loop_id_p3,
    input  wire [  3:0] loop_dir_p3,
    input  wire [  1:0] ind_hit_p3,
    input  wire [ 67:0] ind_entry_p3,
    input  wire [ 93:0] ind_target_p3,
    output wire [  1:0] pipe_valid_p0,
    output wire         pipe_hart_p0,
    output wire [ 93:0] pipe_pc_p0,
    output wire [187:0] pipe_hart_pc_p0,
    output wire         pipe_blank_p0,
    output reg  [  1:0] pipe_valid_p1,
    output reg          pipe_hart_p1,
    output reg  [ 93:0] pipe_pc_p1,
    output reg          pipe_blank_p1,
    output reg  [ 46:0] pipe_expect_p1,
    output reg  [  1:0] pipe_valid_p2,
    output reg          pipe_hart_p2,
    output reg  [ 93:0] pipe_pc_p2,
    output reg          pipe_blank_p2,
    output reg  [  1:0] pipe_valid_p3,
    output reg          pipe_hart_p3,
    output reg  [ 93:0] pipe_pc_p3,
    output reg          pipe_blank_p3,
    output wire [  3:0] pipe_slot_valid_p1,
    output wire [ 15:0] pipe_slot_off_p1,
    output wire [ 11:0] pipe_slot_type_p1,
    output wire [  3:0] pipe_slot_cmp_p1,
    output wire [  3:0] pipe_reach_p1,
    output wire [  3:0] pipe_taken_p1,
    output wire         pipe_p1_override,
    output wire         pipe_p1_disc_b,
    output wire [  3:0] pipe_btb_dir_p3,
    output wire         pipe_p3_override,
    output wire [683:0] pipe_blk_p3,
    output wire [  1:0] pipe_park_valid,
    output wire [  1:0] pipe_park_load,
    output wire [  1:0] pipe_cmt_valid,
    output wire         pipe_cmt_hart,
    output wire [ 11:0] pipe_cmt_idx,
    output wire [  3:0] pipe_cmt_role,
    output wire [683:0] pipe_cmt_entry,
    output wire [187:0] pipe_cmt_target,
    output wire         pipe_nonblank_busy,
    output wire [ 25:0] pipe_events
);

  // The shared definitions hold far more than this module uses.
  // verilator lint_off UNUSEDPARAM
  `include "akb_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer LANES = AKB_LANES;
  localparam integer PC_W = AKB_PC_W;
  localparam integer REGION_W = AKB_REGION_W;
  localparam integer CE_W = AKB_CE_W;
  localparam integer TGT_W = AKB_SLOTS * PC_W;

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------
  wire [LANES*REGION_W-1:0] pipe_seq_p0;
  wire [               1:0] pipe_cause_p0;
  wire [          PC_W-1:0] pipe_expect_p0;
  // Read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  wire [     AKB_HARTS-1:0] pipe_pc_valid_p0;
  wire [     AKB_HARTS-1:0] pipe_first_p0;
  wire [     AKB_HARTS-1:0] pipe_eligible_p0;
  wire [     AKB_HARTS-1:0] pipe_credit2_p0;
  wire                      pipe_older_p0;
  wire                      pipe_train_take_p0;
  // verilator lint_on UNUSEDSIGNAL
  wire                      pipe_train_lost_p0;

  reg  [LANES*REGION_W-1:0] pipe_seq_p1;
  wire [         LANES-1:0] pipe_end_p1;
  wire [       2*LANES-1:0] pipe_btb_dir_p1;
  wire [    LANES*PC_W-1:0] pipe_target0_p1;
  wire [    LANES*PC_W-1:0] pipe_target1_p1;
  wire [    LANES*PC_W-1:0] pipe_fall_p1;
  wire [    LANES*PC_W-1:0] pipe_lane_next_p1;
  // B's return stack operation feeds no later block
  // verilator lint_off UNUSEDSIGNAL
  wire [         LANES-1:0] pipe_push_p1;
  wire [         LANES-1:0] pipe_pop_p1;
  // verilator lint_on UNUSEDSIGNAL
  // B's fall-through feeds no later compare
  // verilator lint_off UNUSEDSIGNAL
  wire [         LANES-1:0] pipe_eq_fall_p1;
  // verilator lint_on UNUSEDSIGNAL
  wire [         LANES-1:0] pipe_fail_p1;
  // B is checked against no later block
  // verilator lint_off UNUSEDSIGNAL
  wire [         LANES-1:0] pipe_leave_p1;
  // verilator lint_on UNUSEDSIGNAL
  wire                      pipe_last_b_p1;
  wire [          PC_W-1:0] pipe_next_pc_p1;

  wire [         LANES-1:0] pipe_fail_p3;
  wire [    LANES*PC_W-1:0] pipe_lane_next_p3;
  wire [          PC_W-1:0] pipe_next_pc_p3;
  wire [   LANES*TGT_W-1:0] pipe_target_p3;
  wire [         LANES-1:0] pipe_live_p3;
  wire                      pipe_fail_a_p3;

  wire [     AKB_HARTS-1:0] pipe_park_ready;
  wire [     AKB_HARTS-1:0] pipe_park_nonblank;
  // Read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  wire [     AKB_HARTS-1:0] pipe_park_commit;
  wire                      pipe_p3_commit;
  // verilator lint_on UNUSEDSIGNAL

  wire                      pipe_kill_rd_p0;
  wire                      pipe_kill_p0;
  wire                      pipe_kill_p1;
  wire                      pipe_kill_p2;
  wire                      pipe_kill_p3;
  wire [         LANES-1:0] pipe_valid_p1_d;
  wire [         LANES-1:0] pipe_valid_p2_d;
  wire [         LANES-1:0] pipe_valid_p3_d;
  wire [         LANES-1:0] pipe_early_p1_d;
  wire [         LANES-1:0] pipe_early_p2_d;
  wire [         LANES-1:0] pipe_early_p3_d;

  // ==========================================================================
  // P0 hart select and candidate registers
  // ==========================================================================
  akb_pipe_select u_select (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_two_hart      (ctl_two_hart),
      .ctl_sweep         (ctl_sweep),
      .ctl_drain         (ctl_drain),
      .ctl_hart_hold     (ctl_hart_hold),
      .ftq_free_cmt_n    (ftq_free_cmt_n),
      .ftq_rd_valid_rd   (ftq_rd_valid_rd),
      .ftq_rd_next_pc_rd (ftq_rd_next_pc_rd),
      .ftq_rd_exe_rd     (ftq_rd_exe_rd),
      .hist_repairing    (hist_repairing),
      .trn_level_high    (trn_level_high),
      .l0_hit_p0         (l0_hit_p0),
      .l0_next_pc_p0     (l0_next_pc_p0),
      .l0_an_valid_p0    (l0_an_valid_p0),
      .l0_an_pc_p0       (l0_an_pc_p0),
      .l0_a_leave_p0     (l0_a_leave_p0),
      .pipe_hart_p1      (pipe_hart_p1),
      .pipe_hart_p2      (pipe_hart_p2),
      .pipe_hart_p3      (pipe_hart_p3),
      .pipe_early_p1_d   (pipe_early_p1_d),
      .pipe_early_p2_d   (pipe_early_p2_d),
      .pipe_early_p3_d   (pipe_early_p3_d),
      .pipe_p1_override  (pipe_p1_override),
      .pipe_p1_disc_b    (pipe_p1_disc_b),
      .pipe_next_pc_p1   (pipe_next_pc_p1),
      .pipe_p3_override  (pipe_p3_override),
      .pipe_next_pc_p3   (pipe_next_pc_p3),
      .pipe_cmt_valid    (pipe_cmt_valid),
      .pipe_park_valid   (pipe_park_valid),
      .pipe_park_ready   (pipe_park_ready),
      .pipe_valid_p0     (pipe_valid_p0),
      .pipe_hart_p0      (pipe_hart_p0),
      .pipe_pc_p0        (pipe_pc_p0),
      .pipe_hart_pc_p0   (pipe_hart_pc_p0),
      .pipe_blank_p0     (pipe_blank_p0),
      .pipe_expect_p0    (pipe_expect_p0),
      .pipe_seq_p0       (pipe_seq_p0),
      .pipe_cause_p0     (pipe_cause_p0),
      .pipe_pc_valid_p0  (pipe_pc_valid_p0),
      .pipe_first_p0     (pipe_first_p0),
      .pipe_eligible_p0  (pipe_eligible_p0),
      .pipe_credit2_p0   (pipe_credit2_p0),
      .pipe_older_p0     (pipe_older_p0),
      .pipe_train_take_p0(pipe_train_take_p0),
      .pipe_train_lost_p0(pipe_train_lost_p0)
  );

  // ==========================================================================
  // Stage registers and kills
  // ==========================================================================
  // A repair kills every stage of its hart, a P3 override P0 to P2 of its
  // hart, and a P1 override P0 of its hart.
  assign pipe_kill_rd_p0 = ftq_rd_valid_rd[pipe_hart_p0]
                         | (pipe_p3_override & (pipe_hart_p3 == pipe_hart_p0));
  assign pipe_kill_p0 = pipe_kill_rd_p0 | (pipe_p1_override & (pipe_hart_p1 == pipe_hart_p0));
  assign pipe_kill_p1 = ftq_rd_valid_rd[pipe_hart_p1]
                      | (pipe_p3_override & (pipe_hart_p3 == pipe_hart_p1));
  assign pipe_kill_p2 = ftq_rd_valid_rd[pipe_hart_p2]
                      | (pipe_p3_override & (pipe_hart_p3 == pipe_hart_p2));
  assign pipe_kill_p3 = ftq_rd_valid_rd[pipe_hart_p3];

  // A discard in P1 drops B on its way to P2
  assign pipe_valid_p1_d = pipe_valid_p0 & {LANES{~pipe_kill_p0}};
  assign pipe_valid_p2_d = pipe_valid_p1 & {~pipe_p1_disc_b, 1'b1} & {LANES{~pipe_kill_p1}};
  assign pipe_valid_p3_d = pipe_valid_p2 & {LANES{~pipe_kill_p2}};

  // Stage valids of the next cycle ahead of the P1 and P3 checks, for the
  // credit
  assign pipe_early_p1_d = pipe_valid_p0 & {LANES{~ftq_rd_valid_rd[pipe_hart_p0]}};
  assign pipe_early_p2_d = pipe_valid_p1 & {LANES{~ftq_rd_valid_rd[pipe_hart_p1]}};
  assign pipe_early_p3_d = pipe_valid_p2 & {LANES{~ftq_rd_valid_rd[pipe_hart_p2]}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_p1 <= {LANES{1'b0}};
      pipe_hart_p1  <= 1'b0;
      pipe_pc_p1    <= {LANES * PC_W{1'b0}};
      pipe_blank_p1 <= 1'b0;
      pipe_valid_p2 <= {LANES{1'b0}};
      pipe_hart_p2  <= 1'b0;
      pipe_pc_p2    <= {LANES * PC_W{1'b0}};
      pipe_blank_p2 <= 1'b0;
      pipe_valid_p3 <= {LANES{1'b0}};
      pipe_hart_p3  <= 1'b0;
      pipe_pc_p3    <= {LANES * PC_W{1'b0}};
      pipe_blank_p3 <= 1'b0;
    end else begin
      pipe_valid_p1 <= pipe_valid_p1_d;
      pipe_hart_p1  <= pipe_hart_p0;
      pipe_pc_p1    <= pipe_pc_p0;
      pipe_blank_p1 <= pipe_blank_p0;
      pipe_valid_p2 <= pipe_valid_p2_d;
      pipe_hart_p2  <= pipe_hart_p1;
      pipe_pc_p2    <= pipe_pc_p1;
      pipe_blank_p2 <= pipe_blank_p1;
      pipe_valid_p3 <= pipe_valid_p3_d;
      pipe_hart_p3  <= pipe_hart_p2;
      pipe_pc_p3    <= pipe_pc_p2;
      pipe_blank_p3 <= pipe_blank_p2;
    end
  end

  always @(posedge clk) begin
    pipe_expect_p1 <= pipe_expect_p0;
    pipe_seq_p1    <= pipe_seq_p0;
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================
  // B's return stack top is the one A's P1 operation leaves. In P3 B keeps
  // this target, because B commits only when A passes its check, and then
  // A's final operation equals its P1 operation.
  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      wire [         1:0] slot_valid_p3;
      wire [         7:0] slot_off_p3;
      wire [         5:0] slot_type_p3;
      wire [         1:0] slot_cmp_p3;
      wire [         1:0] p1_reach_p3;
      wire [         1:0] p1_taken_p3;
      wire                end_p3;
      wire [    PC_W-1:0] target0_p3;
      wire [    PC_W-1:0] target1_p3;
      wire [    PC_W-1:0] fall_p3;
      wire [    PC_W-1:0] p1_next_p3;
      wire [REGION_W-1:0] seq_p3;
      wire                btb_hit_p3;
      wire [         1:0] btb_way_p3;
      wire [         3:0] btb_valid_ways_p3;
      wire [        63:0] btb_entry_p3;
      wire [         3:0] eq_p3;
      wire [         7:0] last_off_p3;
      wire [         1:0] cross_p3;
      wire                push_sel;
      wire                pop_sel;
      wire                eq_push;
      wire [    PC_W-1:0] b_pc;
      wire                s0_eq_b;
      wire                s1_eq_b;

      if (l == 0) begin : g_first
        assign push_sel = 1'b0;
        assign pop_sel  = 1'b0;
        assign eq_push  = 1'b0;
        assign b_pc     = pipe_pc_p1[PC_W+:PC_W];
        assign s0_eq_b  = btb_s0_eq_b_p1;
        assign s1_eq_b  = btb_s1_eq_b_p1;
      end else begin : g_second
        assign push_sel = pipe_push_p1[0];
        assign pop_sel  = pipe_pop_p1[0];
        assign eq_push  = pipe_eq_fall_p1[0];
        assign b_pc     = {PC_W{1'b0}};
        assign s0_eq_b  = 1'b0;
        assign s1_eq_b  = 1'b0;
      end

      // P1 decision
      akb_pipe_p1 u_p1 (
          .ctl_level         (ctl_level),
          .pipe_valid_p1     (pipe_valid_p1[l]),
          .pipe_blank_p1     (pipe_blank_p1),
          .pipe_pc_p1        (pipe_pc_p1[l*PC_W+:PC_W]),
          .pipe_expect_p1    (pipe_expect_p1),
          .pipe_b_pc_p1      (b_pc),
          .pipe_seq_p1       (pipe_seq_p1[l*REGION_W+:REGION_W]),
          .l0_hit_p1         (l0_hit_p1[l]),
          .l0_s0_valid_p1    (l0_s0_valid_p1[l]),
          .l0_s0_off_p1      (l0_s0_off_p1[l*4+:4]),
          .l0_s0_taken_p1    (l0_s0_taken_p1[l]),
          .l0_s1_valid_p1    (l0_s1_valid_p1[l]),
          .l0_s1_off_p1      (l0_s1_off_p1[l*4+:4]),
          .l0_s1_taken_p1    (l0_s1_taken_p1[l]),
          .l0_s1_target_p1   (l0_s1_target_p1[l*PC_W+:PC_W]),
          .btb_hit_p1        (btb_hit_p1[l]),
          .btb_end_p1        (btb_end_p1[l]),
          .btb_s0_valid_p1   (btb_s0_valid_p1[l]),
          .btb_s0_off_p1     (btb_s0_off_p1[l*4+:4]),
          .btb_s0_ctr_p1     (btb_s0_ctr_p1[l*2+:2]),
          .btb_s0_cmp_p1     (btb_s0_cmp_p1[l]),
          .btb_s0_target_p1  (btb_s0_target_p1[l*PC_W+:PC_W]),
          .btb_s1_type_p1    (btb_s1_type_p1[l*3+:3]),
          .btb_s1_off_p1     (btb_s1_off_p1[l*4+:4]),
          .btb_s1_ctr_p1     (btb_s1_ctr_p1[l*2+:2]),
          .btb_s1_cmp_p1     (btb_s1_cmp_p1[l]),
          .btb_s1_target_p1  (btb_s1_target_p1[l*PC_W+:PC_W]),
          .btb_s0_eq_p1      (btb_s0_eq_p1[l]),
          .btb_s1_eq_p1      (btb_s1_eq_p1[l]),
          .btb_s0_eq_b_p1    (s0_eq_b),
          .btb_s1_eq_b_p1    (s1_eq_b),
          .ras_top_p1        (ras_top_p1),
          .ras_next_p1       (ras_next_p1),
          .pipe_push_pc_p1   (pipe_fall_p1[0+:PC_W]),
          .pipe_eq_push_p1   (eq_push),
          .pipe_push_sel_p1  (push_sel),
          .pipe_pop_sel_p1   (pop_sel),
          .pipe_slot_valid_p1(pipe_slot_valid_p1[l*2+:2]),
          .pipe_slot_off_p1  (pipe_slot_off_p1[l*8+:8]),
          .pipe_slot_type_p1 (pipe_slot_type_p1[l*6+:6]),
          .pipe_slot_cmp_p1  (pipe_slot_cmp_p1[l*2+:2]),
          .pipe_reach_p1     (pipe_reach_p1[l*2+:2]),
          .pipe_taken_p1     (pipe_taken_p1[l*2+:2]),
          .pipe_end_p1       (pipe_end_p1[l]),
          .pipe_btb_dir_p1   (pipe_btb_dir_p1[l*2+:2]),
          .pipe_target0_p1   (pipe_target0_p1[l*PC_W+:PC_W]),
          .pipe_target1_p1   (pipe_target1_p1[l*PC_W+:PC_W]),
          .pipe_fall_p1      (pipe_fall_p1[l*PC_W+:PC_W]),
          .pipe_next_pc_p1   (pipe_lane_next_p1[l*PC_W+:PC_W]),
          .pipe_push_p1      (pipe_push_p1[l]),
          .pipe_pop_p1       (pipe_pop_p1[l]),
          .pipe_eq_fall_p1   (pipe_eq_fall_p1[l]),
          .pipe_fail_p1      (pipe_fail_p1[l]),
          .pipe_leave_p1     (pipe_leave_p1[l])
      );

      // P2 and P3 registers
      akb_pipe_p2 u_p2 (
          .clk                   (clk),
          .pipe_slot_valid_p1    (pipe_slot_valid_p1[l*2+:2]),
          .pipe_slot_off_p1      (pipe_slot_off_p1[l*8+:8]),
          .pipe_slot_type_p1     (pipe_slot_type_p1[l*6+:6]),
          .pipe_slot_cmp_p1      (pipe_slot_cmp_p1[l*2+:2]),
          .pipe_reach_p1         (pipe_reach_p1[l*2+:2]),
          .pipe_taken_p1         (pipe_taken_p1[l*2+:2]),
          .pipe_end_p1           (pipe_end_p1[l]),
          .pipe_btb_dir_p1       (pipe_btb_dir_p1[l*2+:2]),
          .pipe_target0_p1       (pipe_target0_p1[l*PC_W+:PC_W]),
          .pipe_target1_p1       (pipe_target1_p1[l*PC_W+:PC_W]),
          .pipe_fall_p1          (pipe_fall_p1[l*PC_W+:PC_W]),
          .pipe_next_pc_p1       (pipe_lane_next_p1[l*PC_W+:PC_W]),
          .pipe_seq_p1           (pipe_seq_p1[l*REGION_W+:REGION_W]),
          .btb_hit_p1            (btb_hit_p1[l]),
          .btb_way_p1            (btb_way_p1[l*2+:2]),
          .btb_valid_ways_p1     (btb_valid_ways_p1[l*4+:4]),
          .btb_entry_p1          (btb_entry_p1[l*64+:64]),
          .pipe_slot_valid_p3    (slot_valid_p3),
          .pipe_slot_off_p3      (slot_off_p3),
          .pipe_slot_type_p3     (slot_type_p3),
          .pipe_slot_cmp_p3      (slot_cmp_p3),
          .pipe_p1_reach_p3      (p1_reach_p3),
          .pipe_p1_taken_p3      (p1_taken_p3),
          .pipe_end_p3           (end_p3),
          .pipe_btb_dir_p3       (pipe_btb_dir_p3[l*2+:2]),
          .pipe_target0_p3       (target0_p3),
          .pipe_target1_p3       (target1_p3),
          .pipe_fall_p3          (fall_p3),
          .pipe_p1_next_p3       (p1_next_p3),
          .pipe_seq_p3           (seq_p3),
          .pipe_btb_hit_p3       (btb_hit_p3),
          .pipe_btb_way_p3       (btb_way_p3),
          .pipe_btb_valid_ways_p3(btb_valid_ways_p3),
          .pipe_btb_entry_p3     (btb_entry_p3),
          .pipe_eq_p3            (eq_p3),
          .pipe_last_off_p3      (last_off_p3),
          .pipe_cross_p3         (cross_p3)
      );

      // P3 decision and commit entry
      akb_pipe_p3 u_p3 (
          .pipe_valid_p3         (pipe_valid_p3[l]),
          .pipe_blank_p3         (pipe_blank_p3),
          .pipe_pc_p3            (pipe_pc_p3[l*PC_W+:PC_W]),
          .pipe_slot_valid_p3    (slot_valid_p3),
          .pipe_slot_off_p3      (slot_off_p3),
          .pipe_slot_type_p3     (slot_type_p3),
          .pipe_slot_cmp_p3      (slot_cmp_p3),
          .pipe_p1_reach_p3      (p1_reach_p3),
          .pipe_p1_taken_p3      (p1_taken_p3),
          .pipe_end_p3           (end_p3),
          .pipe_target0_p3       (target0_p3),
          .pipe_target1_p3       (target1_p3),
          .pipe_fall_p3          (fall_p3),
          .pipe_p1_next_p3       (p1_next_p3),
          .pipe_seq_p3           (seq_p3),
          .pipe_btb_hit_p3       (btb_hit_p3),
          .pipe_btb_way_p3       (btb_way_p3),
          .pipe_btb_valid_ways_p3(btb_valid_ways_p3),
          .pipe_btb_entry_p3     (btb_entry_p3),
          .pipe_eq_p3            (eq_p3),
          .pipe_last_off_p3      (last_off_p3),
          .pipe_cross_p3         (cross_p3),
          .bfn_dir_p3            (bfn_dir_p3[l*2+:2]),
          .bfn_src_p3            (bfn_src_p3[l*4+:4]),
          .bfn_status_p3         (bfn_status_p3[l*4+:4]),
          .bfn_sum_p3            (bfn_sum_p3[l*26+:26]),
          .bfn_scs_p3            (bfn_scs_p3[l*2+:2]),
          .bfn_scc_p3            (bfn_scc_p3[l*2+:2]),
          .bfn_scf_p3            (bfn_scf_p3[l*2+:2]),
          .loop_hit_p3           (loop_hit_p3[l*2+:2]),
          .loop_id_p3            (loop_id_p3[l*12+:12]),
          .loop_dir_p3           (loop_dir_p3[l*2+:2]),
          .ind_hit_p3            (ind_hit_p3[l]),
          .ind_entry_p3          (ind_entry_p3[l*34+:34]),
          .ind_target_p3         (ind_target_p3[l*PC_W+:PC_W]),
          .ras_ckpt_ptr_p3       (ras_ckpt_ptr_p3[l*5+:5]),
          .ras_ckpt_top_p3       (ras_ckpt_top_p3[l*PC_W+:PC_W]),
          .l0_hit_p3             (l0_hit_p3[l]),
          .l0_idx_p3             (l0_idx_p3[l*5+:5]),
          .pipe_fail_p3          (pipe_fail_p3[l]),
          .pipe_next_pc_p3       (pipe_lane_next_p3[l*PC_W+:PC_W]),
          .pipe_blk_p3           (pipe_blk_p3[l*CE_W+:CE_W]),
          .pipe_target_p3        (pipe_target_p3[l*TGT_W+:TGT_W])
      );
    end
  endgenerate

  // ==========================================================================
  // P1 checks
  // ==========================================================================
  // Check 1 discards B when A leaves B's path, and check 2 compares the last
  // valid block with the next A. A discard alone needs no override when P0
  // already took A's L0 pair.
  assign pipe_p1_disc_b = pipe_leave_p1[0] & pipe_valid_p1[1];
  assign pipe_last_b_p1 = pipe_valid_p1[1] & ~pipe_leave_p1[0];
  assign pipe_p1_override = pipe_last_b_p1 ? pipe_fail_p1[1] : pipe_fail_p1[0];
  assign pipe_next_pc_p1  = pipe_last_b_p1 ? pipe_lane_next_p1[PC_W+:PC_W]
                                           : pipe_lane_next_p1[0+:PC_W];

  // ==========================================================================
  // P3 checks
  // ==========================================================================
  assign pipe_fail_a_p3 = pipe_fail_p3[0];
  assign pipe_p3_override = |pipe_fail_p3;
  assign pipe_next_pc_p3  = pipe_fail_a_p3 ? pipe_lane_next_p3[0+:PC_W]
                                           : pipe_lane_next_p3[PC_W+:PC_W];
  assign pipe_live_p3 = {pipe_valid_p3[1] & ~pipe_fail_a_p3, pipe_valid_p3[0]};

  // ==========================================================================
  // Park registers and commit bus
  // ==========================================================================
  akb_pipe_park #(
      .FTQ_DEPTH(FTQ_DEPTH)
  ) u_park (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_two_hart      (ctl_two_hart),
      .ftq_free          (ftq_free),
      .ftq_tail_idx      (ftq_tail_idx),
      .ftq_rd_valid_rd   (ftq_rd_valid_rd),
      .pipe_live_p3      (pipe_live_p3),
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
      .pipe_cmt_role     (pipe_cmt_role),
      .pipe_cmt_entry    (pipe_cmt_entry),
      .pipe_cmt_target   (pipe_cmt_target)
  );

  // ==========================================================================
  // Drain status and events
  // ==========================================================================
  reg     [AKB_EV_W-1:0] pipe_events_c;
  reg                    pipe_loop_any;
  reg                    pipe_ind_any;
  reg                    pipe_sc_any;
  integer                s;
  integer                base;

  assign pipe_nonblank_busy = ((|pipe_valid_p1) & ~pipe_blank_p1)
                            | ((|pipe_valid_p2) & ~pipe_blank_p2)
                            | ((|pipe_valid_p3) & ~pipe_blank_p3)
                            | (|pipe_park_nonblank);

  always @(*) begin
    pipe_loop_any = 1'b0;
    pipe_ind_any  = 1'b0;
    pipe_sc_any   = 1'b0;
    for (s = 0; s < LANES * AKB_SLOTS; s = s + 1) begin
      base = (s / AKB_SLOTS) * CE_W + AKB_CE_SLOT_LSB + (s % AKB_SLOTS) * AKB_CS_W;
      pipe_loop_any = pipe_loop_any
                    | (pipe_cmt_valid[s/AKB_SLOTS]
                       & pipe_cmt_entry[base+AKB_CS_VALID_BIT]
                       & (pipe_cmt_entry[base+AKB_CS_TYPE_LSB+:3] == AKB_BR_COND)
                       & (pipe_cmt_entry[base+AKB_CS_SRC_LSB+:2] == AKB_SRC_LOOP));
      pipe_sc_any = pipe_sc_any
                  | (pipe_cmt_valid[s/AKB_SLOTS]
                     & pipe_cmt_entry[base+AKB_CS_VALID_BIT]
                     & (pipe_cmt_entry[base+AKB_CS_TYPE_LSB+:3] == AKB_BR_COND)
                     & pipe_cmt_entry[base+AKB_CS_SCF_BIT]);
    end
    for (s = 0; s < LANES; s = s + 1) begin
      pipe_ind_any = pipe_ind_any | (pipe_cmt_valid[s] & pipe_cmt_entry[s*CE_W+AKB_CE_IHIT_BIT]);
    end
  end

  // Override events count only overrides whose pair survives the cycle.
  // Block events pulse once per pair.
  wire pipe_alone_p0 = pipe_valid_p0[0] & ~pipe_valid_p0[1];

  always @(*) begin
    pipe_events_c = {AKB_EV_W{1'b0}};
    pipe_events_c[AKB_EV_P1_OVERRIDE] = pipe_p1_override & ~pipe_kill_p1;
    pipe_events_c[AKB_EV_P3_OVERRIDE] = pipe_p3_override & ~pipe_kill_p3;
    pipe_events_c[AKB_EV_TRAIN_SLOT] = pipe_train_lost_p0;
    pipe_events_c[AKB_EV_BLANK] = pipe_valid_p0[0] & pipe_blank_p0;
    pipe_events_c[AKB_EV_L0_HIT] = pipe_valid_p0[0] & ~pipe_blank_p0 & (|l0_hit_p0);
    pipe_events_c[AKB_EV_LOOP_OVERRIDE] = pipe_loop_any;
    pipe_events_c[AKB_EV_IND_HIT] = pipe_ind_any;
    pipe_events_c[AKB_EV_PAIR] = pipe_valid_p0[1];
    pipe_events_c[AKB_EV_B_OUT_HALF] = pipe_alone_p0 & (pipe_cause_p0 == AKB_BOUT_HALF);
    pipe_events_c[AKB_EV_B_OUT_L0] = pipe_alone_p0 & (pipe_cause_p0 == AKB_BOUT_L0);
    pipe_events_c[AKB_EV_B_OUT_CREDIT] = pipe_alone_p0 & (pipe_cause_p0 == AKB_BOUT_CREDIT);
    pipe_events_c[AKB_EV_B_OUT_RESTART] = pipe_alone_p0 & (pipe_cause_p0 == AKB_BOUT_RESTART);
    pipe_events_c[AKB_EV_B_DISC_P1] = pipe_p1_disc_b & ~pipe_kill_p1;
    pipe_events_c[AKB_EV_B_DISC_P3] = pipe_fail_a_p3 & pipe_valid_p3[1] & ~pipe_kill_p3;
    pipe_events_c[AKB_EV_SC_CHANGE] = pipe_sc_any;
  end

  assign pipe_events = pipe_events_c;

endmodule
