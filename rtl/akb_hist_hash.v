// =============================================================================
// akb_hist_hash.v
// 1D weight rows and stack bits of a history
// =============================================================================

module akb_hist_hash #(
    parameter integer RS_DEPTH = 36
) (
    // Global outcomes 11 to 15 are not hashed
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [16+32+RS_DEPTH*22-1:0] hist_in,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                 46:0] hist_pc,
    input  wire [                 31:0] hist_key,
    input  wire                         hist_hart,
    output wire [       RS_DEPTH*8-1:0] hist_w1d_row,
    output wire [         RS_DEPTH-1:0] hist_rs_valid,
    output wire [         RS_DEPTH-1:0] hist_rs_out,
    output wire [                 10:0] hist_ghist,
    output wire [                 31:0] hist_path
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "akb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  // Hash functions take whole PCs and use part of them
  /* verilator lint_off UNUSEDSIGNAL */
  `include "akb_hash.vh"
  /* verilator lint_on UNUSEDSIGNAL */

  localparam integer RSE_W = AKB_RS_ENTRY_W;

  // ==========================================================================
  // Global and path
  // ==========================================================================

  assign hist_ghist = hist_in[AKB_HST_GHIST_LSB+:AKB_UNFILT_W];
  assign hist_path  = hist_in[AKB_HST_PATH_LSB+:AKB_PATH_W];

  // ==========================================================================
  // Rows per depth
  // ==========================================================================

  wire [AKB_W2D_ROW_W-1:0] hist_w2d_row = akb_w2d_row(hist_pc, hist_key, hist_hart);

  genvar depth;
  generate
    for (depth = 0; depth < RS_DEPTH; depth = depth + 1) begin : g_depth
      wire [RSE_W-1:0] hist_entry = hist_in[AKB_HST_RS_LSB+depth*RSE_W+:RSE_W];
      wire [5:0] hist_depth = depth + 1;

      assign hist_rs_valid[depth] = hist_entry[AKB_RSE_VALID_BIT];
      assign hist_rs_out[depth] = hist_entry[AKB_RSE_OUT_BIT];
      assign hist_w1d_row[depth*AKB_W1D_ROW_W+:AKB_W1D_ROW_W] = akb_w1d_row(
          hist_w2d_row,
          hist_entry[AKB_RSE_TAG_LSB+:AKB_RS_TAG_W],
          hist_entry[AKB_RSE_POS_LSB+:AKB_RS_POS_W],
          hist_depth,
          hist_path
      );
    end
  endgenerate

endmodule
