// =============================================================================
// akb_bfn_select.v
// Final direction and source of each conditional slot
// =============================================================================

module akb_bfn_select (
    input  wire [1:0] ctl_level,
    input  wire [7:0] bfn_status_p3,
    input  wire [3:0] bfn_negative_p3,
    input  wire [3:0] pipe_btb_dir_p3,
    input  wire [3:0] loop_use_p3,
    input  wire [3:0] loop_pred_p3,
    output reg  [3:0] bfn_dir_p3,
    output reg  [7:0] bfn_src_p3
);

  // Shared definitions, not all of which are used here
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "akb_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SUMS = AKB_LANES * AKB_SLOTS;

  reg     [1:0] bfn_status;
  integer       slot;

  // ---------------------------------------------------------------------------
  // First matching rule per lane slot
  // ---------------------------------------------------------------------------

  always @(*) begin
    for (slot = 0; slot < SUMS; slot = slot + 1) begin
      bfn_status = bfn_status_p3[2*slot+:2];

      if ((ctl_level == AKB_LVL_BASE) || (bfn_status == AKB_ST_UNSEEN)) begin
        bfn_dir_p3[slot]      = pipe_btb_dir_p3[slot];
        bfn_src_p3[2*slot+:2] = AKB_SRC_COUNTER;
      end else if (bfn_status != AKB_ST_NON_BIASED) begin
        bfn_dir_p3[slot]      = (bfn_status == AKB_ST_BIASED_T);
        bfn_src_p3[2*slot+:2] = AKB_SRC_BIASED;
      end else if ((ctl_level == AKB_LVL_LOOP) && loop_use_p3[slot]) begin
        bfn_dir_p3[slot]      = loop_pred_p3[slot];
        bfn_src_p3[2*slot+:2] = AKB_SRC_LOOP;
      end else begin
        bfn_dir_p3[slot]      = ~bfn_negative_p3[slot];
        bfn_src_p3[2*slot+:2] = AKB_SRC_NEURAL;
      end
    end
  end

endmodule
