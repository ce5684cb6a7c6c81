// =============================================================================
// akb_pipe_p1.v
// P1 slot decode, directions and next PC of one lane
// =============================================================================

module akb_pipe_p1 (
    input  wire [ 1:0] ctl_level,
    input  wire        pipe_valid_p1,
    input  wire        pipe_blank_p1,
    input  wire [46:0] pipe_pc_p1,
    input  wire [46:0] pipe_expect_p1,
    input  wire [46:0] pipe_b_pc_p1,
    input  wire [42:0] pipe_seq_p1,
    input  wire        l0_hit_p1,
    input  wire        l0_s0_valid_p1,
    input  wire [ 3:0] l0_s0_off_p1,
    input  wire        l0_s0_taken_p1,
    input  wire        l0_s1_valid_p1,
    input  wire [ 3:0] l0_s1_off_p1,
    input  wire        l0_s1_taken_p1,
    input  wire [46:0] l0_s1_target_p1,
    input  wire        btb_hit_p1,
    input  wire        btb_end_p1,
    input  wire        btb_s0_valid_p1,
    input  wire [ 3:0] btb_s0_off_p1,
    // Only the direction bit of a BTB counter is used here
    // verilator lint_off UNUSEDSIGNAL
    input  wire [ 1:0] btb_s0_ctr_p1,
    // verilator lint_on UNUSEDSIGNAL
    input  wire        btb_s0_cmp_p1,
    input  wire [46:0] btb_s0_target_p1,
    input  wire [ 2:0] btb_s1_type_p1,
    input  wire [ 3:0] btb_s1_off_p1,
    // verilator lint_off UNUSEDSIGNAL
    input  wire [ 1:0] btb_s1_ctr_p1,
    // verilator lint_on UNUSEDSIGNAL
    input  wire        btb_s1_cmp_p1,
    input  wire [46:0] btb_s1_target_p1,
    input  wire        btb_s0_eq_p1,
    input  wire        btb_s1_eq_p1,
    input  wire        btb_s0_eq_b_p1,
    input  wire        btb_s1_eq_b_p1,
    input  wire [46:0] ras_top_p1,
    input  wire [46:0] ras_next_p1,
    input  wire [46:0] pipe_push_pc_p1,
    input  wire        pipe_eq_push_p1,
    input  wire        pipe_push_sel_p1,
    input  wire        pipe_pop_sel_p1,
    output wire [ 1:0] pipe_slot_valid_p1,
    output wire [ 7:0] pipe_slot_off_p1,
    output wire [ 5:0] pipe_slot_type_p1,
    output wire [ 1:0] pipe_slot_cmp_p1,
    output wire [ 1:0] pipe_reach_p1,
    output wire [ 1:0] pipe_taken_p1,
    output wire        pipe_end_p1,
    output wire [ 1:0] pipe_btb_dir_p1,
    output wire [46:0] pipe_target0_p1,
    output wire [46:0] pipe_target1_p1,
    output wire [46:0] pipe_fall_p1,
    output wire [46:0] pipe_next_pc_p1,
    output wire        pipe_push_p1,
    output wire        pipe_pop_p1,
    output wire        pipe_eq_fall_p1,
    output wire        pipe_fail_p1,
    output wire        pipe_leave_p1
);

  // The shared definitions hold far more than this module uses.
  // verilator lint_off UNUSEDPARAM
  `include "akb_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // --------------------------------------------------------------------------
  // Usable slots
  // --------------------------------------------------------------------------
  wire [AKB_OFF_W-1:0] pipe_start_p1;
  wire                 pipe_live_p1;
  wire                 pipe_use0_p1;
  wire                 pipe_use1_p1;

  assign pipe_start_p1 = pipe_pc_p1[AKB_OFF_W-1:0];
  assign pipe_live_p1 = ~pipe_blank_p1;
  assign pipe_use0_p1  = pipe_live_p1 & btb_hit_p1 & btb_s0_valid_p1
                       & (btb_s0_off_p1 >= pipe_start_p1);
  assign pipe_use1_p1  = pipe_live_p1 & btb_hit_p1 & (btb_s1_type_p1 != AKB_BR_NONE)
                       & (btb_s1_off_p1 >= pipe_start_p1);

  // --------------------------------------------------------------------------
  // Directions
  // --------------------------------------------------------------------------
  wire pipe_neural_p1;
  wire pipe_same0_p1;
  wire pipe_same1_p1;
  wire pipe_cond1_p1;
  wire pipe_ret1_p1;
  wire pipe_ind1_p1;
  wire pipe_dir0_p1;
  wire pipe_dir1_p1;
  wire pipe_taken0_p1;
  wire pipe_reach1_p1;
  wire pipe_taken1_p1;
  wire pipe_fall1_p1;

  assign pipe_neural_p1 = (ctl_level != AKB_LVL_BASE);
  assign pipe_same0_p1 = l0_hit_p1 & l0_s0_valid_p1 & (l0_s0_off_p1 == btb_s0_off_p1);
  assign pipe_same1_p1 = l0_hit_p1 & l0_s1_valid_p1 & (l0_s1_off_p1 == btb_s1_off_p1);
  assign pipe_cond1_p1 = (btb_s1_type_p1 == AKB_BR_COND);
  assign pipe_ret1_p1 = (btb_s1_type_p1 == AKB_BR_RET);
  assign pipe_ind1_p1 = (btb_s1_type_p1 == AKB_BR_IJUMP) | (btb_s1_type_p1 == AKB_BR_ICALL);

  assign pipe_dir0_p1 = (pipe_neural_p1 & pipe_same0_p1) ? l0_s0_taken_p1 : btb_s0_ctr_p1[1];
  assign pipe_dir1_p1 = ~pipe_cond1_p1
                      | ((pipe_neural_p1 & pipe_same1_p1) ? l0_s1_taken_p1 : btb_s1_ctr_p1[1]);

  assign pipe_taken0_p1 = pipe_use0_p1 & pipe_dir0_p1;
  assign pipe_reach1_p1 = pipe_use1_p1 & ~pipe_taken0_p1;
  assign pipe_taken1_p1 = pipe_reach1_p1 & pipe_dir1_p1;
  assign pipe_fall1_p1 = pipe_reach1_p1 & ~pipe_dir1_p1 & btb_end_p1;

  // --------------------------------------------------------------------------
  // Targets and fall-through
  // --------------------------------------------------------------------------
  wire                pipe_s1_l0_p1;
  wire [ AKB_OFF_W:0] pipe_fall_sum_p1;
  wire                pipe_fall_cross_p1;
  wire [AKB_PC_W-1:0] pipe_seq_pc_p1;

  // The return stack top is the one the earlier block of the pair leaves
  wire [AKB_PC_W-1:0] pipe_ras_p1;

  assign pipe_ras_p1 = pipe_push_sel_p1 ? pipe_push_pc_p1
                     : pipe_pop_sel_p1 ? ras_next_p1 : ras_top_p1;

  assign pipe_s1_l0_p1 = pipe_ind1_p1 & pipe_same1_p1;
  assign pipe_target0_p1 = btb_s0_target_p1;
  assign pipe_target1_p1 = pipe_ret1_p1 ? pipe_ras_p1
                         : pipe_s1_l0_p1 ? l0_s1_target_p1 : btb_s1_target_p1;

  assign pipe_fall_sum_p1 = {1'b0, btb_s1_off_p1} + (btb_s1_cmp_p1 ? 5'd1 : 5'd2);
  assign pipe_fall_cross_p1 = pipe_fall_sum_p1[AKB_OFF_W];
  assign pipe_fall_p1 = {
    pipe_fall_cross_p1 ? pipe_seq_p1 : pipe_pc_p1[AKB_PC_W-1:AKB_OFF_W],
    pipe_fall_sum_p1[AKB_OFF_W-1:0]
  };
  assign pipe_seq_pc_p1 = {pipe_seq_p1, {AKB_OFF_W{1'b0}}};

  assign pipe_next_pc_p1 = pipe_taken0_p1 ? pipe_target0_p1
                         : pipe_taken1_p1 ? pipe_target1_p1
                         : pipe_fall1_p1 ? pipe_fall_p1 : pipe_seq_pc_p1;

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  // A is checked against B's PC in the same form as against the next A, so
  // that both checks settle together. B's push candidate is A's
  // fall-through, so B takes A's result (pipe_eq_push_p1).
  wire pipe_eq_next_p1;
  wire pipe_eq_b_push_p1;
  wire pipe_eq_b_next_p1;
  // The fall-through result of the check against B has no reader
  // verilator lint_off UNUSEDSIGNAL
  wire pipe_eq_b_fall_p1;
  // verilator lint_on UNUSEDSIGNAL

  assign pipe_eq_b_push_p1 = (pipe_push_pc_p1 == pipe_b_pc_p1);

  akb_pipe_check u_check_next (
      .pipe_ref_p1       (pipe_expect_p1),
      .pipe_region_p1    (pipe_pc_p1[AKB_PC_W-1:AKB_OFF_W]),
      .pipe_seq_p1       (pipe_seq_p1),
      .pipe_fall_off_p1  (pipe_fall_sum_p1[AKB_OFF_W-1:0]),
      .pipe_fall_cross_p1(pipe_fall_cross_p1),
      .btb_s0_eq_p1      (btb_s0_eq_p1),
      .btb_s1_eq_p1      (btb_s1_eq_p1),
      .ras_top_p1        (ras_top_p1),
      .ras_next_p1       (ras_next_p1),
      .pipe_eq_push_p1   (pipe_eq_push_p1),
      .l0_s1_target_p1   (l0_s1_target_p1),
      .pipe_push_sel_p1  (pipe_push_sel_p1),
      .pipe_pop_sel_p1   (pipe_pop_sel_p1),
      .pipe_ret1_p1      (pipe_ret1_p1),
      .pipe_s1_l0_p1     (pipe_s1_l0_p1),
      .pipe_taken0_p1    (pipe_taken0_p1),
      .pipe_taken1_p1    (pipe_taken1_p1),
      .pipe_fall1_p1     (pipe_fall1_p1),
      .pipe_eq_fall_p1   (pipe_eq_fall_p1),
      .pipe_eq_next_p1   (pipe_eq_next_p1)
  );

  akb_pipe_check u_check_b (
      .pipe_ref_p1       (pipe_b_pc_p1),
      .pipe_region_p1    (pipe_pc_p1[AKB_PC_W-1:AKB_OFF_W]),
      .pipe_seq_p1       (pipe_seq_p1),
      .pipe_fall_off_p1  (pipe_fall_sum_p1[AKB_OFF_W-1:0]),
      .pipe_fall_cross_p1(pipe_fall_cross_p1),
      .btb_s0_eq_p1      (btb_s0_eq_b_p1),
      .btb_s1_eq_p1      (btb_s1_eq_b_p1),
      .ras_top_p1        (ras_top_p1),
      .ras_next_p1       (ras_next_p1),
      .pipe_eq_push_p1   (pipe_eq_b_push_p1),
      .l0_s1_target_p1   (l0_s1_target_p1),
      .pipe_push_sel_p1  (pipe_push_sel_p1),
      .pipe_pop_sel_p1   (pipe_pop_sel_p1),
      .pipe_ret1_p1      (pipe_ret1_p1),
      .pipe_s1_l0_p1     (pipe_s1_l0_p1),
      .pipe_taken0_p1    (pipe_taken0_p1),
      .pipe_taken1_p1    (pipe_taken1_p1),
      .pipe_fall1_p1     (pipe_fall1_p1),
      .pipe_eq_fall_p1   (pipe_eq_b_fall_p1),
      .pipe_eq_next_p1   (pipe_eq_b_next_p1)
  );

  assign pipe_fail_p1  = pipe_valid_p1 & pipe_live_p1 & ~pipe_eq_next_p1;
  assign pipe_leave_p1 = pipe_valid_p1 & pipe_live_p1 & ~pipe_eq_b_next_p1;

  // Return stack operation
  assign pipe_push_p1 = pipe_taken1_p1
                      & ((btb_s1_type_p1 == AKB_BR_CALL) | (btb_s1_type_p1 == AKB_BR_ICALL));
  assign pipe_pop_p1 = pipe_taken1_p1 & pipe_ret1_p1;

  // --------------------------------------------------------------------------
  // Slot outputs
  // --------------------------------------------------------------------------
  assign pipe_slot_valid_p1 = {pipe_use1_p1, pipe_use0_p1};
  assign pipe_slot_off_p1 = {
    btb_s1_off_p1 & {AKB_OFF_W{pipe_use1_p1}}, btb_s0_off_p1 & {AKB_OFF_W{pipe_use0_p1}}
  };
  assign pipe_slot_type_p1 = {
    pipe_use1_p1 ? btb_s1_type_p1 : AKB_BR_NONE, pipe_use0_p1 ? AKB_BR_COND : AKB_BR_NONE
  };
  assign pipe_slot_cmp_p1 = {pipe_use1_p1 & btb_s1_cmp_p1, pipe_use0_p1 & btb_s0_cmp_p1};
  assign pipe_reach_p1 = {pipe_reach1_p1, pipe_use0_p1};
  assign pipe_taken_p1 = {pipe_taken1_p1, pipe_taken0_p1};
  assign pipe_end_p1 = pipe_use1_p1 & btb_end_p1;
  assign pipe_btb_dir_p1 = {btb_s1_ctr_p1[1], btb_s0_ctr_p1[1]};

endmodule
