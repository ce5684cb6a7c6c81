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
  localparam integer REACH_N = 4;

  // ==========================================================================
  // Rows of A
  // ==========================================================================

  wire [ROW_W-1:0] hist_row_a = akb_w2d_row(hist_pc[0+:PC_W], hist_key, hist_hart);
  wire [ROW_W-1:0] hist_row_b = akb_w2d_row(hist_pc[PC_W+:PC_W], hist_key, hist_hart);

  wire [ROW_W-1:0] hist_short_a = akb_sc_short_row(hist_row_a, hist_ghist);
  wire [ROW_W-1:0] hist_long_a = akb_sc_long_row(hist_row_a, hist_ghist, hist_path);

  // ==========================================================================
  // Rows of B per reach pattern of A
  // ==========================================================================

  // Each pattern shifts zeros in for the directions of A's conditional
  // slots. The directions arrive last, so they are added to the picked row
  // afterwards, which the rows allow because they are linear in the history.
  wire [REACH_N*ROW_W-1:0] hist_short_base;
  wire [REACH_N*ROW_W-1:0] hist_long_base;

  genvar reach;
  generate
    for (reach = 0; reach < REACH_N; reach = reach + 1) begin : g_reach
      localparam [1:0] PATTERN = reach;

      reg     [  GH_W-1:0] hist_ghist_b;
      reg     [PATH_W-1:0] hist_path_b;
      integer              slot;

      always @* begin
        hist_ghist_b = hist_ghist;
        hist_path_b  = hist_path;
        for (slot = 0; slot < AKB_SLOTS; slot = slot + 1) begin
          if (PATTERN[slot]) begin
            if (hist_a_cond[slot]) begin
              hist_ghist_b = {hist_ghist_b[GH_W-2:0], 1'b0};
            end
            hist_path_b = {hist_path_b[PATH_W-3:0], hist_a_pbits[slot*2+:2]};
          end
        end
      end

      assign hist_short_base[reach*ROW_W+:ROW_W] = akb_sc_short_row(hist_row_b, hist_ghist_b);
      assign hist_long_base[reach*ROW_W+:ROW_W] = akb_sc_long_row(
          hist_row_b, hist_ghist_b, hist_path_b
      );
    end
  endgenerate

  // ==========================================================================
  // Late directions
  // ==========================================================================

  wire [1:0] hist_shift = hist_a_reach & hist_a_cond;

  // Newest outcome in bit 0
  wire [1:0] hist_new_bits = {
    hist_shift[0] & hist_shift[1] & hist_a_taken[0],
    hist_shift[1] ? hist_a_taken[1] : (hist_shift[0] & hist_a_taken[0])
  };
  wire [GH_W-1:0] hist_new_ghist = {{(GH_W - 2) {1'b0}}, hist_new_bits};

  wire [ROW_W-1:0] hist_short_new = akb_sc_short_row({ROW_W{1'b0}}, hist_new_ghist);
  wire [ROW_W-1:0] hist_long_new = akb_sc_long_row({ROW_W{1'b0}}, hist_new_ghist, {PATH_W{1'b0}});

  wire [ROW_W-1:0] hist_short_b = hist_short_base[hist_a_reach*ROW_W+:ROW_W] ^ hist_short_new;
  wire [ROW_W-1:0] hist_long_b = hist_long_base[hist_a_reach*ROW_W+:ROW_W] ^ hist_long_new;

  assign hist_sc_short = {hist_short_b, hist_short_a};
  assign hist_sc_long  = {hist_long_b, hist_long_a};

endmodule
