// =============================================================================
// akb_hist_loop.v
// Speculative loop iteration counts for a run of slots
// =============================================================================

module akb_hist_loop #(
    parameter integer SLOTS = 2
) (
    input  wire [  64*10-1:0] hist_cnt_in,
    input  wire [  SLOTS-1:0] hist_slot_hit,
    input  wire [SLOTS*6-1:0] hist_slot_id,
    input  wire [  SLOTS-1:0] hist_slot_cont,
    output wire [  64*10-1:0] hist_cnt_out
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "akb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CNT_W = AKB_LOOP_CNT_W;
  localparam integer ID_W = AKB_LOOP_ID_W;
  localparam integer RUN_W = $clog2(SLOTS + 1);
  localparam [CNT_W:0] CNT_MAX = {1'b0, {CNT_W{1'b1}}};

  // ==========================================================================
  // Per entry
  // ==========================================================================

  // Slots act in order. A slot that leaves the loop clears the count and a
  // slot that continues adds one, so only the continuing slots after the
  // last clear and whether any clear happened are needed. The count plus
  // every possible run is formed from the register alone, and the late slot
  // fields only pick one of them.
  genvar entry;
  genvar step;
  genvar slot;
  generate
    for (entry = 0; entry < AKB_LOOP_ENTRIES; entry = entry + 1) begin : g_entry

      wire [CNT_W-1:0] hist_cnt = hist_cnt_in[entry*CNT_W+:CNT_W];

      // Saturated sums ahead of the slots, padded to a power of two so that
      // every run value reads a defined entry
      wire [(1<<RUN_W)*CNT_W-1:0] hist_inc;
      for (step = 0; step < (1 << RUN_W); step = step + 1) begin : g_inc
        wire [CNT_W:0] hist_sum = {1'b0, hist_cnt} + step[CNT_W:0];
        assign hist_inc[step*CNT_W+:CNT_W] = (hist_sum > CNT_MAX) ?
            CNT_MAX[CNT_W-1:0] : hist_sum[CNT_W-1:0];
      end

      // Slots of this entry
      wire [SLOTS-1:0] hist_match;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
        assign hist_match[slot] = hist_slot_hit[slot] & (hist_slot_id[slot*ID_W+:ID_W] == entry);
      end
      wire [SLOTS-1:0] hist_stop = hist_match & ~hist_slot_cont;

      // Continuing slots with no clear after them
      reg [SLOTS-1:0] hist_counted;
      reg [RUN_W-1:0] hist_run;
      reg hist_later;
      integer slot_a;
      always @(*) begin
        hist_later = 1'b0;
        for (slot_a = SLOTS - 1; slot_a >= 0; slot_a = slot_a - 1) begin
          hist_counted[slot_a] = hist_match[slot_a] & hist_slot_cont[slot_a] & ~hist_later;
          hist_later = hist_later | hist_stop[slot_a];
        end
        hist_run = {RUN_W{1'b0}};
        for (slot_a = 0; slot_a < SLOTS; slot_a = slot_a + 1) begin
          hist_run = hist_run + {{(RUN_W - 1) {1'b0}}, hist_counted[slot_a]};
        end
      end

      assign hist_cnt_out[entry*CNT_W+:CNT_W] = (|hist_stop) ?
          {{(CNT_W - RUN_W) {1'b0}}, hist_run} : hist_inc[hist_run*CNT_W+:CNT_W];

    end
  endgenerate

endmodule
