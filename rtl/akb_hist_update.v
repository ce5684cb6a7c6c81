// ============================================================================
// akb_hist_update.v
// History update for a run of branch slots
// ============================================================================

module akb_hist_update #(
    parameter integer RS_DEPTH = 36,
    parameter integer SLOTS    = 2
) (
    input  wire [16+32+RS_DEPTH*22-1:0] hist_in,
    input  wire [            SLOTS-1:0] hist_slot_reach,
    input  wire [            SLOTS-1:0] hist_slot_cond,
    input  wire [            SLOTS-1:0] hist_slot_taken,
    input  wire [            SLOTS-1:0] hist_slot_nb,
    input  wire [         SLOTS*12-1:0] hist_slot_tag,
    input  wire [          SLOTS*2-1:0] hist_slot_path,
    output wire [16+32+RS_DEPTH*22-1:0] hist_out
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "akb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Layout
  // ==========================================================================

  localparam integer HST_W = AKB_GHIST_W + AKB_PATH_W + RS_DEPTH * AKB_RS_ENTRY_W;
  localparam integer RSE_W = AKB_RS_ENTRY_W;
  localparam integer TAG_W = AKB_RS_TAG_W;
  localparam integer POS_W = AKB_RS_POS_W;
  localparam [POS_W-1:0] POS_MAX = {POS_W{1'b1}};

  // ==========================================================================
  // Slot chain
  // ==========================================================================

  genvar slot;
  genvar depth;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot

      wire [HST_W-1:0] hist_cur;
      wire [HST_W-1:0] hist_next;

      if (slot == 0) begin : g_first
        assign hist_cur = hist_in;
      end else begin : g_chain
        assign hist_cur = g_slot[slot-1].hist_next;
      end

      // Slot inputs
      wire [TAG_W-1:0] hist_tag = hist_slot_tag[slot*TAG_W+:TAG_W];
      wire hist_taken = hist_slot_taken[slot];
      wire hist_shift = hist_slot_reach[slot] & hist_slot_cond[slot];
      wire hist_front = hist_shift & hist_slot_nb[slot];

      // Global and path
      wire [AKB_GHIST_W-1:0] hist_ghist = hist_cur[AKB_HST_GHIST_LSB+:AKB_GHIST_W];
      wire [AKB_PATH_W-1:0] hist_path = hist_cur[AKB_HST_PATH_LSB+:AKB_PATH_W];
      wire [AKB_GHIST_W-1:0] hist_ghist_next = hist_shift ?
          {hist_ghist[AKB_GHIST_W-2:0], hist_taken} : hist_ghist;
      wire [AKB_PATH_W-1:0] hist_path_next = hist_slot_reach[slot] ?
          {hist_path[AKB_PATH_W-AKB_PATH_BITS-1:0], hist_slot_path[slot*AKB_PATH_BITS+:AKB_PATH_BITS]} :
          hist_path;

      // Aged entries and match vector
      wire [RS_DEPTH*RSE_W-1:0] hist_aged;
      wire [RS_DEPTH-2:0] hist_match;
      wire [RS_DEPTH-1:1] hist_above;

      for (depth = 0; depth < RS_DEPTH; depth = depth + 1) begin : g_age
        wire [RSE_W-1:0] hist_entry = hist_cur[AKB_HST_RS_LSB+depth*RSE_W+:RSE_W];
        wire hist_valid = hist_entry[AKB_RSE_VALID_BIT];
        wire [POS_W-1:0] hist_pos = hist_entry[AKB_RSE_POS_LSB+:POS_W];
        wire [POS_W-1:0] hist_pos_next = (hist_pos == POS_MAX) ? POS_MAX : hist_pos + 1'b1;

        assign hist_aged[depth*RSE_W+:RSE_W] = hist_valid ?
            {hist_entry[RSE_W-1:POS_W], hist_pos_next} : hist_entry;
      end

      // A match at the deepest entry acts like a miss, so it is not compared
      for (depth = 0; depth < RS_DEPTH - 1; depth = depth + 1) begin : g_match
        wire [RSE_W-1:0] hist_entry = hist_cur[AKB_HST_RS_LSB+depth*RSE_W+:RSE_W];
        assign hist_match[depth] = hist_entry[AKB_RSE_VALID_BIT]
            & (hist_entry[AKB_RSE_TAG_LSB+:TAG_W] == hist_tag);
      end

      // A match at a shallower depth stops the shift here
      for (depth = 1; depth < RS_DEPTH; depth = depth + 1) begin : g_above
        assign hist_above[depth] = |hist_match[depth-1:0];
      end

      // One shift mux per depth
      wire [RS_DEPTH*RSE_W-1:0] hist_front_rs;
      assign hist_front_rs[0+:RSE_W] = {1'b1, hist_tag, hist_taken, {POS_W{1'b0}}};
      for (depth = 1; depth < RS_DEPTH; depth = depth + 1) begin : g_shift
        assign hist_front_rs[depth*RSE_W+:RSE_W] = hist_above[depth] ?
            hist_aged[depth*RSE_W+:RSE_W] : hist_aged[(depth-1)*RSE_W+:RSE_W];
      end

      wire [RS_DEPTH*RSE_W-1:0] hist_rs_next = hist_front ? hist_front_rs :
          (hist_shift ? hist_aged : hist_cur[AKB_HST_RS_LSB+:RS_DEPTH*RSE_W]);

      assign hist_next = {hist_rs_next, hist_path_next, hist_ghist_next};

    end
  endgenerate

  assign hist_out = g_slot[SLOTS-1].hist_next;

endmodule
