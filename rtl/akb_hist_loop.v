// =============================================================================
// akb_hist_loop.v
// Speculative loop iteration counts for a run of slots
// =============================================================================

module akb_hist_loop #(
    parameter integer SLOTS   = 2,
    parameter integer ONE_HIT = 0
) (
    input  wire [  64*10-1:0] hist_cnt_in,
    input  wire [  SLOTS-1:0] hist_slot_hit,
    input  wire [  SLOTS-1:0] hist_slot_reach,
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
  localparam [CNT_W:0] CNT_MAX = {1'b0, {CNT_W{1'b1}}};

  // ==========================================================================
  // Per entry, at most one hit in the run
  // ==========================================================================

  // With ONE_HIT set the caller ensures that no two slots of the run hit one
  // entry, as the first-hit filter of a pair does. An entry then adds one,
  // clears or keeps its count, and the late reach and direction of each slot
  // are reduced to these two decisions once, ahead of their fan-out to every
  // entry.
  genvar entry;
  genvar step;
  genvar slot;
  generate
    if (ONE_HIT != 0) begin : g_one_hit

      wire [SLOTS-1:0] hist_add = hist_slot_reach & hist_slot_cont;
      wire [SLOTS-1:0] hist_stop = hist_slot_reach & ~hist_slot_cont;

      for (entry = 0; entry < AKB_LOOP_ENTRIES; entry = entry + 1) begin : g_entry
        wire [CNT_W-1:0] hist_cnt = hist_cnt_in[entry*CNT_W+:CNT_W];
        wire [CNT_W:0] hist_sum = {1'b0, hist_cnt} + {{CNT_W{1'b0}}, 1'b1};
        wire [CNT_W-1:0] hist_inc = (hist_sum > CNT_MAX) ? CNT_MAX[CNT_W-1:0] : hist_sum[CNT_W-1:0];

        wire [SLOTS-1:0] hist_match;
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
          assign hist_match[slot] = hist_slot_hit[slot] & (hist_slot_id[slot*ID_W+:ID_W] == entry);
        end

        wire hist_inc_en = |(hist_match & hist_add);
        wire hist_keep_en = ~(|(hist_match & hist_stop)) & ~hist_inc_en;

        assign hist_cnt_out[entry*CNT_W+:CNT_W] = ({CNT_W{hist_inc_en}} & hist_inc)
            | ({CNT_W{hist_keep_en}} & hist_cnt);
      end

    end else begin : g_any_hit

      // Slots act in order. A slot that leaves the loop clears the count and a
      // slot that continues adds one, so only the continuing slots after the
      // last clear and whether any clear happened are needed. The count plus
      // every possible run is formed from the register alone, and the late
      // slot fields only pick one of them through a one-hot run length.
      for (entry = 0; entry < AKB_LOOP_ENTRIES; entry = entry + 1) begin : g_entry

        wire [CNT_W-1:0] hist_cnt = hist_cnt_in[entry*CNT_W+:CNT_W];

        // Saturated sums and cleared values per run length
        wire [(SLOTS+1)*CNT_W-1:0] hist_inc;
        wire [(SLOTS+1)*CNT_W-1:0] hist_clr;
        for (step = 0; step <= SLOTS; step = step + 1) begin : g_inc
          wire [CNT_W:0] hist_sum = {1'b0, hist_cnt} + step[CNT_W:0];
          assign hist_inc[step*CNT_W+:CNT_W] = (hist_sum > CNT_MAX) ?
            CNT_MAX[CNT_W-1:0] : hist_sum[CNT_W-1:0];
          assign hist_clr[step*CNT_W+:CNT_W] = step[CNT_W-1:0];
        end

        // Slots of this entry
        wire [SLOTS-1:0] hist_match;
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
          assign hist_match[slot] = hist_slot_hit[slot] & hist_slot_reach[slot]
            & (hist_slot_id[slot*ID_W+:ID_W] == entry);
        end
        wire [SLOTS-1:0] hist_stop = hist_match & ~hist_slot_cont;
        wire hist_clear = |hist_stop;

        // Continuing slots with no clear after them, and their number one-hot
        reg [SLOTS-1:0] hist_counted;
        reg [SLOTS:0] hist_run;
        integer slot_a;
        integer pattern;
        integer ones;
        always @(*) begin
          for (slot_a = 0; slot_a < SLOTS; slot_a = slot_a + 1) begin
            hist_counted[slot_a] = hist_match[slot_a] & hist_slot_cont[slot_a]
              & ~(|(hist_stop >> (slot_a + 1)));
          end
          hist_run = {(SLOTS + 1) {1'b0}};
          for (pattern = 0; pattern < (1 << SLOTS); pattern = pattern + 1) begin
            ones = 0;
            for (slot_a = 0; slot_a < SLOTS; slot_a = slot_a + 1) begin
              ones = ones + ((pattern >> slot_a) & 1);
            end
            if (hist_counted == pattern[SLOTS-1:0]) hist_run[ones] = 1'b1;
          end
        end

        reg [CNT_W-1:0] hist_next;
        integer run;
        always @(*) begin
          hist_next = {CNT_W{1'b0}};
          for (run = 0; run <= SLOTS; run = run + 1) begin
            if (hist_run[run]) begin
              hist_next = hist_next | (hist_clear ? hist_clr[run*CNT_W+:CNT_W] : hist_inc[run*CNT_W+:CNT_W]);
            end
          end
        end

        assign hist_cnt_out[entry*CNT_W+:CNT_W] = hist_next;

      end
    end
  endgenerate

endmodule
