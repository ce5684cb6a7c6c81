// =============================================================================
// akb_hist_rec.v
// Replay records of the FTQ entries
// =============================================================================

module akb_hist_rec #(
    parameter integer FTQ_DEPTH = 48
) (
    input wire clk,

    // Commit writes, lane-major slots
    input wire [ 1:0] hist_wr_en,
    input wire [11:0] hist_wr_idx,
    input wire [ 3:0] hist_wr_valid,
    input wire [ 3:0] hist_wr_reach,
    input wire [ 3:0] hist_wr_cond,
    input wire [ 3:0] hist_wr_taken,
    input wire [ 7:0] hist_wr_stat,
    input wire [15:0] hist_wr_off,
    input wire [47:0] hist_wr_tag,
    input wire [ 3:0] hist_wr_lhit,
    input wire [ 3:0] hist_wr_ldir,
    input wire [23:0] hist_wr_lid,

    // Correction of a redirected entry, per hart
    input wire [ 1:0] hist_fix_en,
    input wire [11:0] hist_fix_idx,
    input wire [ 7:0] hist_fix_off,
    input wire [ 1:0] hist_fix_taken,
    input wire [ 1:0] hist_fix_branch,

    // Replay lane reads for the next cycle, one-hot entry selects, lane l of
    // hart h at h * 2 + l
    input wire [4*FTQ_DEPTH-1:0] hist_rd_hot,
    output wire [7:0] hist_rd_reach,
    output wire [7:0] hist_rd_cond,
    output wire [7:0] hist_rd_taken,
    output wire [7:0] hist_rd_nb,
    output wire [95:0] hist_rd_tag,
    output wire [15:0] hist_rd_path,
    output wire [7:0] hist_rd_lhit,
    output wire [7:0] hist_rd_ldir,
    output wire [47:0] hist_rd_lid
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "akb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  // Hash functions take whole PCs and use part of them
  /* verilator lint_off UNUSEDSIGNAL */
  `include "akb_hash.vh"
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Record layout
  // ==========================================================================

  localparam integer RS_VALID = 0;
  localparam integer RS_REACH = 1;
  localparam integer RS_COND = 2;
  localparam integer RS_TAKEN = 3;
  localparam integer RS_STAT = 4;
  localparam integer RS_OFF = 6;
  localparam integer RS_TAG = 10;
  localparam integer RS_LHIT = 22;
  localparam integer RS_LDIR = 23;
  localparam integer RS_LID = 24;
  localparam integer RS_W = 30;
  localparam integer REC_W = 2 * RS_W;
  localparam integer IDX_W = AKB_FTQ_IDX_W;
  localparam integer RD_LANES = 4;

  // ==========================================================================
  // Correction
  // ==========================================================================

  // A slot above the offset is no longer reached. The slot at the offset is
  // reached with the redirect direction, or removed when it is no branch.
  function [REC_W-1:0] hist_fix;
    input [REC_W-1:0] rec;
    input [AKB_OFF_W-1:0] off;
    input taken;
    input branch;
    integer slot;
    reg [AKB_OFF_W-1:0] slot_off;
    begin
      hist_fix = rec;
      for (slot = 0; slot < 2; slot = slot + 1) begin
        slot_off = rec[slot*RS_W+RS_OFF+:AKB_OFF_W];
        if (rec[slot*RS_W+RS_VALID]) begin
          if (slot_off > off) begin
            hist_fix[slot*RS_W+RS_REACH] = 1'b0;
          end else if (slot_off == off) begin
            hist_fix[slot*RS_W+RS_REACH] = branch;
            hist_fix[slot*RS_W+RS_TAKEN] = taken;
          end
        end
      end
    end
  endfunction

  // ==========================================================================
  // Storage
  // ==========================================================================

  reg [FTQ_DEPTH*REC_W-1:0] hist_rec_q;
  wire [FTQ_DEPTH*REC_W-1:0] hist_rec_d;
  wire [FTQ_DEPTH*REC_W-1:0] hist_rec_fixed;

  wire [2*REC_W-1:0] hist_wr_rec;

  genvar entry;
  genvar lane;
  genvar rec_slot;
  generate
    for (lane = 0; lane < AKB_LANES; lane = lane + 1) begin : g_wr
      for (rec_slot = 0; rec_slot < AKB_SLOTS; rec_slot = rec_slot + 1) begin : g_slot
        localparam integer IN = lane * 2 + rec_slot;
        assign hist_wr_rec[lane*REC_W+rec_slot*RS_W+:RS_W] = {
          hist_wr_lid[IN*6+:6],
          hist_wr_ldir[IN],
          hist_wr_lhit[IN],
          hist_wr_tag[IN*12+:12],
          hist_wr_off[IN*4+:4],
          hist_wr_stat[IN*2+:2],
          hist_wr_taken[IN],
          hist_wr_cond[IN],
          hist_wr_reach[IN] & hist_wr_valid[IN],
          hist_wr_valid[IN]
        };
      end
    end
  endgenerate

  generate
    for (entry = 0; entry < FTQ_DEPTH; entry = entry + 1) begin : g_entry
      wire [REC_W-1:0] hist_cur = hist_rec_q[entry*REC_W+:REC_W];
      wire hist_fix0 = hist_fix_en[0] & (hist_fix_idx[0+:IDX_W] == entry);
      wire hist_fix1 = hist_fix_en[1] & (hist_fix_idx[IDX_W+:IDX_W] == entry);
      wire hist_wr0 = hist_wr_en[0] & (hist_wr_idx[0+:IDX_W] == entry);
      wire hist_wr1 = hist_wr_en[1] & (hist_wr_idx[IDX_W+:IDX_W] == entry);

      wire [REC_W-1:0] hist_fixed0 = hist_fix(
          hist_cur, hist_fix_off[0+:4], hist_fix_taken[0], hist_fix_branch[0]
      );
      wire [REC_W-1:0] hist_fixed1 = hist_fix(
          hist_cur, hist_fix_off[4+:4], hist_fix_taken[1], hist_fix_branch[1]
      );

      // The two commit lanes name different entries
      assign hist_rec_fixed[entry*REC_W+:REC_W] = hist_fix0 ? hist_fixed0 :
          (hist_fix1 ? hist_fixed1 : hist_cur);
      assign hist_rec_d[entry*REC_W+:REC_W] = (hist_fix0 | hist_fix1) ?
          hist_rec_fixed[entry*REC_W+:REC_W] : (hist_wr0 ? hist_wr_rec[0+:REC_W] :
          (hist_wr1 ? hist_wr_rec[REC_W+:REC_W] : hist_cur));

      // Records are storage and are not reset
      always @(posedge clk) begin
        hist_rec_q[entry*REC_W+:REC_W] <= hist_rec_d[entry*REC_W+:REC_W];
      end
    end

    // ========================================================================
    // Replay lanes
    // ========================================================================

    for (lane = 0; lane < RD_LANES; lane = lane + 1) begin : g_lane
      wire [FTQ_DEPTH-1:0] hist_hot = hist_rd_hot[lane*FTQ_DEPTH+:FTQ_DEPTH];

      // The lanes read the records as they stand after this cycle's correction,
      // because akb_hist registers them for the next replay step. The commit
      // writes are left out of the read to keep the commit bus off this path.
      // A hart commits nothing from its accepting cycle to its last replay
      // step, and the other hart writes only its own half. AND-OR read, zero
      // when no select is set.
      reg [REC_W-1:0] hist_rec;
      integer rd_entry;
      always @(*) begin
        hist_rec = {REC_W{1'b0}};
        for (rd_entry = 0; rd_entry < FTQ_DEPTH; rd_entry = rd_entry + 1) begin
          hist_rec = hist_rec | (hist_rec_fixed[rd_entry*REC_W+:REC_W] & {REC_W{hist_hot[rd_entry]}});
        end
      end

      for (rec_slot = 0; rec_slot < 2; rec_slot = rec_slot + 1) begin : g_slot
        localparam integer OUT = lane * 2 + rec_slot;
        wire [RS_W-1:0] hist_slot = hist_rec[rec_slot*RS_W+:RS_W];
        wire [AKB_OFF_W-1:0] hist_off = hist_slot[RS_OFF+:AKB_OFF_W];

        assign hist_rd_reach[OUT] = hist_slot[RS_REACH];
        assign hist_rd_cond[OUT] = hist_slot[RS_COND];
        assign hist_rd_taken[OUT] = hist_slot[RS_TAKEN];
        assign hist_rd_nb[OUT] = (hist_slot[RS_STAT+:2] == AKB_ST_NON_BIASED);
        assign hist_rd_tag[OUT*AKB_RS_TAG_W+:AKB_RS_TAG_W] = hist_slot[RS_TAG+:AKB_RS_TAG_W];
        assign hist_rd_path[OUT*2+:2] = akb_path_bits({{(AKB_PC_W - AKB_OFF_W) {1'b0}}, hist_off});
        assign hist_rd_lhit[OUT] = hist_slot[RS_LHIT];
        assign hist_rd_ldir[OUT] = hist_slot[RS_LDIR];
        assign hist_rd_lid[OUT*AKB_LOOP_ID_W+:AKB_LOOP_ID_W] = hist_slot[RS_LID+:AKB_LOOP_ID_W];
      end
    end
  endgenerate

endmodule
