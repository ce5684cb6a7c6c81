// =============================================================================
// akb_hist_sc.v
// Short and long corrector rows of a pair
// =============================================================================

module akb_hist_sc (
    // History before block A
    input wire [15:0] hist_ghist,
    input wire [31:0] hist_path,

    // Slots of A as they enter the history
    input wire [1:0] hist_a_reach,
    input wire [1:0] hist_a_cond,
    input wire [1:0] hist_a_taken,
    input wire [3:0] hist_a_pbits,

    // Block PCs, A on lane 0
    input wire [93:0] hist_pc,
    input wire [31:0] hist_key,
    input wire        hist_hart,

    output wire [15:0] hist_sc_short,
    output wire [15:0] hist_sc_long
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "akb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  // Hash functions take whole PCs and use part of them
  /* verilator lint_off UNUSEDSIGNAL */
  `include "akb_hash.vh"
  /* verilator lint_on UNUSEDSIGNAL */

  localparam integer PC_W = AKB_PC_W;
  localparam integer ROW_W = AKB_SC_ROW_W;
  localparam integer GH_W = AKB_GHIST_W;
  localparam integer PATH_W = AKB_PATH_W;
  localparam integer PATTERN_N = 4;

  // ==========================================================================
  // Rows of A
  // ==========================================================================

  wire [ROW_W-1:0] hist_row_a = akb_w2d_row(hist_pc[0+:PC_W], hist_key, hist_hart);
  wire [ROW_W-1:0] hist_row_b = akb_w2d_row(hist_pc[PC_W+:PC_W], hist_key, hist_hart);

  wire [ROW_W-1:0] hist_short_a = akb_sc_short_row(hist_row_a, hist_ghist);
  wire [ROW_W-1:0] hist_long_a = akb_sc_long_row(hist_row_a, hist_ghist, hist_path);

  // ==========================================================================
  // Parts of B's rows per shift pattern of A
  // ==========================================================================

  // The rows are linear in the history, so B's rows are the XOR of a global
  // part picked by the slots of A that shift an outcome, a path part picked
  // by the slots of A that are reached, and the bits that A shifts in. Reach,
  // types, offsets and directions all come late in P1, so every part is
  // formed from the registered history ahead of them, and only the picks and
  // the XOR of the new bits follow them.
  wire [PATTERN_N*ROW_W-1:0] hist_short_part;
  wire [PATTERN_N*ROW_W-1:0] hist_ghist_part;
  wire [PATTERN_N*ROW_W-1:0] hist_path_part;

  genvar pattern;
  generate
    for (pattern = 0; pattern < PATTERN_N; pattern = pattern + 1) begin : g_pattern
      // Slots that shift, one bit each
      localparam integer SHIFT_N = (pattern % 2) + (pattern / 2);

      wire [  GH_W-1:0] hist_ghist_b = hist_ghist << SHIFT_N;
      wire [PATH_W-1:0] hist_path_b = hist_path << (2 * SHIFT_N);

      assign hist_short_part[pattern*ROW_W+:ROW_W] = akb_sc_short_row({ROW_W{1'b0}}, hist_ghist_b);
      assign hist_ghist_part[pattern*ROW_W+:ROW_W] = akb_sc_long_row(
          {ROW_W{1'b0}}, hist_ghist_b, {PATH_W{1'b0}}
      );
      assign hist_path_part[pattern*ROW_W+:ROW_W] = akb_sc_long_row(
          {ROW_W{1'b0}}, {GH_W{1'b0}}, hist_path_b
      );
    end
  endgenerate

  // ==========================================================================
  // Late bits of A
  // ==========================================================================

  wire [1:0] hist_shift = hist_a_reach & hist_a_cond;

  // Newest outcome and newest path bits at the bottom
  wire [1:0] hist_new_bits = {
    hist_shift[0] & hist_shift[1] & hist_a_taken[0],
    hist_shift[1] ? hist_a_taken[1] : (hist_shift[0] & hist_a_taken[0])
  };
  wire [3:0] hist_new_pbits = {
    {2{hist_a_reach[0] & hist_a_reach[1]}} & hist_a_pbits[1:0],
    hist_a_reach[1] ? hist_a_pbits[3:2] : ({2{hist_a_reach[0]}} & hist_a_pbits[1:0])
  };
  wire [GH_W-1:0] hist_new_ghist = {{(GH_W - 2) {1'b0}}, hist_new_bits};
  wire [PATH_W-1:0] hist_new_path = {{(PATH_W - 4) {1'b0}}, hist_new_pbits};

  wire [ROW_W-1:0] hist_short_new = akb_sc_short_row({ROW_W{1'b0}}, hist_new_ghist);
  wire [ROW_W-1:0] hist_long_new = akb_sc_long_row({ROW_W{1'b0}}, hist_new_ghist, hist_new_path);

  wire [ROW_W-1:0] hist_short_b = hist_row_b ^ hist_short_part[hist_shift*ROW_W+:ROW_W]
      ^ hist_short_new;
  wire [ROW_W-1:0] hist_long_b = hist_row_b ^ hist_ghist_part[hist_shift*ROW_W+:ROW_W]
      ^ hist_path_part[hist_a_reach*ROW_W+:ROW_W] ^ hist_long_new;

  assign hist_sc_short = {hist_short_b, hist_short_a};
  assign hist_sc_long  = {hist_long_b, hist_long_a};

endmodule
