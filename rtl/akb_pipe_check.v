// =============================================================================
// akb_pipe_check.v
// Compare of a lane's P1 next PC with one PC
// =============================================================================

module akb_pipe_check (
    input  wire [46:0] pipe_ref_p1,
    input  wire [42:0] pipe_region_p1,
    input  wire [42:0] pipe_seq_p1,
    input  wire [ 3:0] pipe_fall_off_p1,
    input  wire        pipe_fall_cross_p1,
    input  wire        btb_s0_eq_p1,
    input  wire        btb_s1_eq_p1,
    input  wire [46:0] ras_top_p1,
    input  wire [46:0] ras_next_p1,
    input  wire        pipe_eq_push_p1,
    input  wire [46:0] l0_s1_target_p1,
    input  wire        pipe_push_sel_p1,
    input  wire        pipe_pop_sel_p1,
    input  wire        pipe_ret1_p1,
    input  wire        pipe_s1_l0_p1,
    input  wire        pipe_taken0_p1,
    input  wire        pipe_taken1_p1,
    input  wire        pipe_fall1_p1,
    output wire        pipe_eq_fall_p1,
    output wire        pipe_eq_next_p1
);

  // The shared definitions hold far more than this module uses.
  // verilator lint_off UNUSEDPARAM
  `include "akb_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // --------------------------------------------------------------------------
  // Candidate compares
  // --------------------------------------------------------------------------
  // Every candidate is compared while the directions settle, and the slot
  // decode only picks among the results. The BTB targets come compared from
  // the BTB, ahead of its way select. The three return stack candidates are
  // compared apart, because the earlier block's operation picks among them
  // late. The fall-through is compared by its two region candidates, which
  // come from registers, and the late carry of the slot 1 offset picks
  // between the results.
  wire pipe_eq_fall_seq_p1;
  wire pipe_eq_fall_pc_p1;
  wire pipe_eq_fall_off_p1;
  wire pipe_eq_top_p1;
  wire pipe_eq_below_p1;
  wire pipe_eq_l0_p1;
  wire pipe_eq_seq_p1;

  assign pipe_eq_fall_seq_p1 = (pipe_seq_p1 == pipe_ref_p1[AKB_PC_W-1:AKB_OFF_W]);
  assign pipe_eq_fall_pc_p1  = (pipe_region_p1 == pipe_ref_p1[AKB_PC_W-1:AKB_OFF_W]);
  assign pipe_eq_fall_off_p1 = (pipe_fall_off_p1 == pipe_ref_p1[AKB_OFF_W-1:0]);
  assign pipe_eq_top_p1      = (ras_top_p1 == pipe_ref_p1);
  assign pipe_eq_below_p1    = (ras_next_p1 == pipe_ref_p1);
  assign pipe_eq_l0_p1       = (l0_s1_target_p1 == pipe_ref_p1);
  assign pipe_eq_seq_p1      = pipe_eq_fall_seq_p1 & (pipe_ref_p1[AKB_OFF_W-1:0] == 4'd0);

  assign pipe_eq_fall_p1 = pipe_eq_fall_off_p1
                         & (pipe_fall_cross_p1 ? pipe_eq_fall_seq_p1 : pipe_eq_fall_pc_p1);

  // --------------------------------------------------------------------------
  // Pick by the slot decode
  // --------------------------------------------------------------------------
  wire pipe_eq_ras_p1;
  wire pipe_eq_t1_p1;

  assign pipe_eq_ras_p1 = pipe_push_sel_p1 ? pipe_eq_push_p1
                        : pipe_pop_sel_p1 ? pipe_eq_below_p1 : pipe_eq_top_p1;
  assign pipe_eq_t1_p1 = pipe_ret1_p1 ? pipe_eq_ras_p1
                       : pipe_s1_l0_p1 ? pipe_eq_l0_p1 : btb_s1_eq_p1;
  assign pipe_eq_next_p1 = pipe_taken0_p1 ? btb_s0_eq_p1
                         : pipe_taken1_p1 ? pipe_eq_t1_p1
                         : pipe_fall1_p1 ? pipe_eq_fall_p1 : pipe_eq_seq_p1;

endmodule
