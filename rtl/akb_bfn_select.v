// =============================================================================
// akb_bfn_select.v
// Final direction and source of each conditional slot
// =============================================================================

module akb_bfn_select (
    input  wire [1:0] ctl_level,
    input  wire       ctl_sc_en,
    input  wire [7:0] bfn_status_p3,
    input  wire [3:0] bfn_negative_p3,
    input  wire [3:0] bfn_low_p3,
    input  wire [3:0] pipe_btb_dir_p3,
    input  wire [3:0] loop_use_p3,
    input  wire [3:0] loop_pred_p3,
    input  wire [7:0] sc_sign_p3,
    input  wire [7:0] sc_conf_p3,
    output reg  [3:0] bfn_dir_p3,
    output reg  [7:0] bfn_src_p3,
    output reg  [3:0] bfn_scs_p3,
    output reg  [3:0] bfn_scc_p3,
    output reg  [3:0] bfn_scf_p3
);

  // Shared definitions, not all of which are used here
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "akb_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SUMS = AKB_LANES * AKB_SLOTS;

  reg     [1:0] bfn_status;
  reg           bfn_non_biased;
  reg           bfn_use_neural;
  reg           bfn_early_dir;
  reg           bfn_sc_flip0;
  reg           bfn_sc_flip1;
  reg     [3:0] bfn_dir_by_sum;
  integer       slot;

  // ---------------------------------------------------------------------------
  // First matching rule per lane slot
  // ---------------------------------------------------------------------------
  // Everything but the sign and the low-confidence bit of the sum is known
  // early in P3, so the rules ahead of the neural rows and the SC changes for
  // either sign are settled first. The direction is formed for each of the
  // four values of the low-confidence bit and the sign, which then select it,
  // so the two late bits of the sum pass one 4-to-1 select.

  always @(*) begin
    for (slot = 0; slot < SUMS; slot = slot + 1) begin
      bfn_status = bfn_status_p3[2*slot+:2];
      bfn_non_biased = (ctl_level != AKB_LVL_BASE) && (bfn_status == AKB_ST_NON_BIASED);
      bfn_use_neural = bfn_non_biased && !((ctl_level == AKB_LVL_LOOP) && loop_use_p3[slot]);

      if ((ctl_level == AKB_LVL_BASE) || (bfn_status == AKB_ST_UNSEEN)) begin
        bfn_early_dir         = pipe_btb_dir_p3[slot];
        bfn_src_p3[2*slot+:2] = AKB_SRC_COUNTER;
      end else if (bfn_status != AKB_ST_NON_BIASED) begin
        bfn_early_dir         = (bfn_status == AKB_ST_BIASED_T);
        bfn_src_p3[2*slot+:2] = AKB_SRC_BIASED;
      end else if ((ctl_level == AKB_LVL_LOOP) && loop_use_p3[slot]) begin
        bfn_early_dir         = loop_pred_p3[slot];
        bfn_src_p3[2*slot+:2] = AKB_SRC_LOOP;
      end else begin
        bfn_early_dir         = 1'b0;
        bfn_src_p3[2*slot+:2] = AKB_SRC_NEURAL;
      end

      // SC change for a negative sum (d = 0) and for a non-negative one (d = 1)
      bfn_sc_flip0 = ctl_sc_en & sc_conf_p3[2*slot] & sc_sign_p3[2*slot];
      bfn_sc_flip1 = ctl_sc_en & sc_conf_p3[2*slot+1] & ~sc_sign_p3[2*slot+1];

      // Index {low confidence, negative}
      bfn_dir_by_sum[0] = bfn_use_neural | bfn_early_dir;
      bfn_dir_by_sum[1] = ~bfn_use_neural & bfn_early_dir;
      bfn_dir_by_sum[2] = bfn_use_neural ? ~bfn_sc_flip1 : bfn_early_dir;
      bfn_dir_by_sum[3] = bfn_use_neural ? bfn_sc_flip0 : bfn_early_dir;
      bfn_dir_p3[slot] = bfn_dir_by_sum[{bfn_low_p3[slot], bfn_negative_p3[slot]}];

      // Recorded SC bits of d
      bfn_scs_p3[slot] = bfn_non_biased &
          (bfn_negative_p3[slot] ? sc_sign_p3[2*slot] : sc_sign_p3[2*slot+1]);
      bfn_scc_p3[slot] = bfn_non_biased &
          (bfn_negative_p3[slot] ? sc_conf_p3[2*slot] : sc_conf_p3[2*slot+1]);
      bfn_scf_p3[slot] = bfn_use_neural & bfn_low_p3[slot] &
          (bfn_negative_p3[slot] ? bfn_sc_flip0 : bfn_sc_flip1);
    end
  end

endmodule
