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
  localparam integer RUN_W = 4;
  localparam [CNT_W:0] CNT_MAX = {1'b0, {CNT_W{1'b1}}};

  // ==========================================================================
  // Per entry
  // ==========================================================================

  // Slots act in order. A slot that leaves the loop clears the count and a
  // slot that continues adds one, so only the run after the last clear and
  // whether any clear happened are needed, and one adder serves every slot.
  genvar entry;
  generate
    for (entry = 0; entry < AKB_LOOP_ENTRIES; entry = entry + 1) begin : g_entry

      wire [CNT_W-1:0] hist_cnt = hist_cnt_in[entry*CNT_W+:CNT_W];

      reg [RUN_W-1:0] hist_run;
      reg hist_clear;
      integer slot;

      always @(*) begin
        hist_run   = {RUN_W{1'b0}};
        hist_clear = 1'b0;
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin
          if (hist_slot_hit[slot] && (hist_slot_id[slot*ID_W+:ID_W] == entry)) begin
            if (hist_slot_cont[slot]) begin
              hist_run = hist_run + 1'b1;
            end else begin
              hist_run   = {RUN_W{1'b0}};
              hist_clear = 1'b1;
            end
          end
        end
      end

      wire [CNT_W:0] hist_sum = (hist_clear ? {(CNT_W + 1) {1'b0}} : {1'b0, hist_cnt})
          + {{(CNT_W + 1 - RUN_W) {1'b0}}, hist_run};

      assign hist_cnt_out[entry*CNT_W+:CNT_W] = (hist_sum > CNT_MAX) ?
          CNT_MAX[CNT_W-1:0] : hist_sum[CNT_W-1:0];

    end
  endgenerate

endmodule
