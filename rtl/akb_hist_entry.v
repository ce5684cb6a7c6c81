// =============================================================================
// akb_hist_entry.v
// History fields of the slots of one commit entry
// =============================================================================

module akb_hist_entry (
    // Only the blank bit, the PC region and the slot history fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [341:0] hist_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [  1:0] hist_valid,
    output wire [  1:0] hist_reach,
    output wire [  1:0] hist_taken,
    output wire [  1:0] hist_cond,
    output wire [  3:0] hist_stat,
    output wire [  1:0] hist_nb,
    output wire [  7:0] hist_off,
    output wire [ 23:0] hist_tag,
    output wire [  3:0] hist_path,
    output wire [  1:0] hist_lhit,
    output wire [  1:0] hist_ldir,
    output wire [ 11:0] hist_lid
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
  localparam integer TAG_W = AKB_RS_TAG_W;
  localparam integer ID_W = AKB_LOOP_ID_W;

  wire [PC_W-1:AKB_OFF_W] hist_region = hist_entry[AKB_CE_PC_LSB+AKB_OFF_W+:PC_W-AKB_OFF_W];
  wire                    hist_blank = hist_entry[AKB_CE_BLANK_BIT];

  genvar slot;
  generate
    for (slot = 0; slot < AKB_SLOTS; slot = slot + 1) begin : g_slot
      wire [AKB_CS_W-1:0] hist_cs = hist_entry[AKB_CE_SLOT_LSB+slot*AKB_CS_W+:AKB_CS_W];
      wire [AKB_OFF_W-1:0] hist_slot_off = hist_cs[AKB_CS_OFF_LSB+:AKB_OFF_W];
      wire [PC_W-1:0] hist_slot_pc = {hist_region, hist_slot_off};
      wire [1:0] hist_slot_stat = hist_cs[AKB_CS_STAT_LSB+:2];

      assign hist_valid[slot] = hist_cs[AKB_CS_VALID_BIT] & ~hist_blank;
      assign hist_reach[slot] = hist_cs[AKB_CS_REACH_BIT];
      assign hist_taken[slot] = hist_cs[AKB_CS_TAKEN_BIT];
      assign hist_cond[slot] = (hist_cs[AKB_CS_TYPE_LSB+:3] == AKB_BR_COND);
      assign hist_stat[slot*2+:2] = hist_slot_stat;
      assign hist_nb[slot] = (hist_slot_stat == AKB_ST_NON_BIASED);
      assign hist_off[slot*AKB_OFF_W+:AKB_OFF_W] = hist_slot_off;
      assign hist_tag[slot*TAG_W+:TAG_W] = akb_rs_tag(hist_slot_pc);
      assign hist_path[slot*AKB_PATH_BITS+:AKB_PATH_BITS] = akb_path_bits(hist_slot_pc);
      assign hist_lhit[slot] = hist_cs[AKB_CS_LHIT_BIT];
      assign hist_ldir[slot] = hist_cs[AKB_CS_LDIR_BIT];
      assign hist_lid[slot*ID_W+:ID_W] = hist_cs[AKB_CS_LID_LSB+:ID_W];
    end
  endgenerate

endmodule
