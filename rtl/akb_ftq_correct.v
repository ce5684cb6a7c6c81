// =============================================================================
// akb_ftq_correct.v
// Slot and discovered-branch correction of one entry
// =============================================================================

module akb_ftq_correct (
    input  wire [351:0] ftq_view,
    input  wire [  3:0] ftq_off,
    input  wire         ftq_branch,
    input  wire         ftq_taken,
    input  wire [  2:0] ftq_type,
    input  wire         ftq_cmp,
    output reg  [  1:0] ftq_cor_reach,
    output reg  [  1:0] ftq_cor_taken,
    output wire [  9:0] ftq_cor_disc
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "akb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CE_W = AKB_CE_W;
  localparam integer OFF_W = AKB_OFF_W;
  localparam integer DISC_W = 10;
  localparam integer DISC_VALID = 0;
  localparam integer DISC_OFF_LSB = 1;

  // ===========================================================================
  // Slots
  // ===========================================================================
  // A slot above the redirected offset is no longer reached. The slot at the
  // offset stays reached only as a branch, with the redirect direction.
  reg [1:0] ftq_at_off;

  integer s;
  always @(*) begin
    for (s = 0; s < 2; s = s + 1) begin : slot
      reg             present;
      reg [OFF_W-1:0] off;
      present = ftq_view[AKB_CE_SLOT_LSB+s*AKB_CS_W+AKB_CS_VALID_BIT];
      off = ftq_view[AKB_CE_SLOT_LSB+s*AKB_CS_W+AKB_CS_OFF_LSB+:OFF_W];
      ftq_at_off[s] = present & (off == ftq_off);
      if (present && (off > ftq_off)) begin
        ftq_cor_reach[s] = 1'b0;
        ftq_cor_taken[s] = 1'b0;
      end else if (ftq_at_off[s]) begin
        ftq_cor_reach[s] = ftq_branch;
        ftq_cor_taken[s] = ftq_branch & ftq_taken;
      end else begin
        ftq_cor_reach[s] = ftq_view[AKB_CE_SLOT_LSB+s*AKB_CS_W+AKB_CS_REACH_BIT];
        ftq_cor_taken[s] = ftq_view[AKB_CE_SLOT_LSB+s*AKB_CS_W+AKB_CS_TAKEN_BIT];
      end
    end
  end

  // ===========================================================================
  // Discovered branch
  // ===========================================================================
  // A branch with no slot at its offset replaces the discovered branch. An
  // older discovered branch survives only below the new offset.
  wire [DISC_W-1:0] ftq_old_disc = ftq_view[CE_W+:DISC_W];
  wire ftq_keep_old = ftq_old_disc[DISC_VALID] & (ftq_old_disc[DISC_OFF_LSB+:OFF_W] < ftq_off);
  wire ftq_new_disc = ftq_branch & ~(|ftq_at_off);

  assign ftq_cor_disc = ftq_new_disc ? {ftq_taken, ftq_cmp, ftq_type, ftq_off, 1'b1} :
                        ftq_keep_old ? ftq_old_disc : {DISC_W{1'b0}};

endmodule
