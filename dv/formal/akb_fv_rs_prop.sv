// =============================================================================
// akb_fv_rs_prop.sv
// Recency stack order of every history copy
// =============================================================================

module akb_fv_rs_prop #(
    parameter int RS_DEPTH  = 4,
    // Copies checked: bit 0 replica, bit 1 H_final, bit 2 H_spec
    parameter int COPY_MASK = 7,
    // Checks: bit 0 prefix, bit 1 unique tags, bit 2 position order
    parameter int KIND_MASK = 7
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [2*(48+RS_DEPTH*22)-1:0]    hist_spec_q,
    input logic [2*(48+RS_DEPTH*22)-1:0]    hist_final_q,
    input logic [2*(48+RS_DEPTH*22)-1:0]    hist_rep_q
);

  `include "akb_defs.vh"

  localparam int HST_W = AKB_GHIST_W + AKB_PATH_W + RS_DEPTH * AKB_RS_ENTRY_W;

  `include "akb_fv_rs.svh"

  // ==========================================================================
  // Per hart and copy
  // ==========================================================================

  for (genvar hart = 0; hart < 2; hart++) begin : g_hart

    logic [HST_W-1:0] spec;
    logic [HST_W-1:0] final_h;
    logic [HST_W-1:0] rep;

    assign spec    = hist_spec_q[hart*HST_W+:HST_W];
    assign final_h = hist_final_q[hart*HST_W+:HST_W];
    assign rep     = hist_rep_q[hart*HST_W+:HST_W];

    always @(posedge clk) begin
      if (rst_n) begin
        if (COPY_MASK[2] && KIND_MASK[0]) ast_spec_prefix : assert property (rs_prefix(spec));
        if (COPY_MASK[2] && KIND_MASK[1]) ast_spec_unique : assert property (rs_unique(spec));
        if (COPY_MASK[2] && KIND_MASK[2]) ast_spec_order : assert property (rs_order(spec));
        if (COPY_MASK[1] && KIND_MASK[0]) ast_final_prefix : assert property (rs_prefix(final_h));
        if (COPY_MASK[1] && KIND_MASK[1]) ast_final_unique : assert property (rs_unique(final_h));
        if (COPY_MASK[1] && KIND_MASK[2]) ast_final_order : assert property (rs_order(final_h));
        if (COPY_MASK[0] && KIND_MASK[0]) ast_rep_prefix : assert property (rs_prefix(rep));
        if (COPY_MASK[0] && KIND_MASK[1]) ast_rep_unique : assert property (rs_unique(rep));
        if (COPY_MASK[0] && KIND_MASK[2]) ast_rep_order : assert property (rs_order(rep));
      end
    end

  end

endmodule
