// =============================================================================
// akb_btb_far.v
// Far-region table of the BTB
// =============================================================================

module akb_btb_far (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [ 30:0] btb_far_region_tr,
    input  wire         btb_far_alloc_tr,
    output wire [  3:0] btb_far_idx_tr,
    output wire [495:0] btb_far_table
);

  // The shared definitions hold names for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "akb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TABLE_W = AKB_FAR_ENTRIES * AKB_FAR_W;

  reg     [        TABLE_W-1:0] btb_far_table_q;
  reg     [  AKB_FAR_IDX_W-1:0] btb_far_ptr_q;

  // ---------------------------------------------------------------------------
  // Search
  // ---------------------------------------------------------------------------
  // All entries reset to zero, so several can match. The lowest one is taken.
  reg     [AKB_FAR_ENTRIES-1:0] btb_far_match_tr;
  reg     [  AKB_FAR_IDX_W-1:0] btb_far_first_tr;
  integer                       i;

  always @* begin
    for (i = 0; i < AKB_FAR_ENTRIES; i = i + 1) begin
      btb_far_match_tr[i] = (btb_far_table_q[i*AKB_FAR_W+:AKB_FAR_W] == btb_far_region_tr);
    end
  end

  always @* begin
    btb_far_first_tr = {AKB_FAR_IDX_W{1'b0}};
    for (i = AKB_FAR_ENTRIES - 1; i >= 0; i = i - 1) begin
      if (btb_far_match_tr[i]) begin
        btb_far_first_tr = i[AKB_FAR_IDX_W-1:0];
      end
    end
  end

  wire btb_far_hit_tr = |btb_far_match_tr;

  assign btb_far_idx_tr = btb_far_hit_tr ? btb_far_first_tr : btb_far_ptr_q;

  // ---------------------------------------------------------------------------
  // Round-robin replacement
  // ---------------------------------------------------------------------------
  wire btb_far_replace_tr = btb_far_alloc_tr & ~btb_far_hit_tr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      btb_far_table_q <= {TABLE_W{1'b0}};
      btb_far_ptr_q   <= {AKB_FAR_IDX_W{1'b0}};
    end else if (btb_far_replace_tr) begin
      btb_far_table_q[btb_far_ptr_q*AKB_FAR_W+:AKB_FAR_W] <= btb_far_region_tr;
      btb_far_ptr_q <= btb_far_ptr_q + 1'b1;
    end
  end

  assign btb_far_table = btb_far_table_q;

endmodule
