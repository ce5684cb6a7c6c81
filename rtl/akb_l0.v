// =============================================================================
// akb_l0.v
// 32-entry fully associative next-block predictor
// =============================================================================

module akb_l0 (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [ 31:0] ctl_key0,
    input  wire [ 31:0] ctl_key1,
    input  wire         ctl_sweep,
    input  wire         pipe_valid_p0,
    input  wire         pipe_hart_p0,
    input  wire [ 46:0] pipe_pc_p0,
    input  wire         pipe_blank_p0,
    input  wire         pipe_cmt_valid,
    input  wire         pipe_cmt_hart,
    /* verilator lint_off UNUSEDSIGNAL */
    // The L0 reads only the block, BTB and slot fields of the commit entry
    input  wire [335:0] pipe_cmt_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 93:0] pipe_cmt_target,
    output wire         l0_hit_p0,
    output wire [ 46:0] l0_next_pc_p0,
    output wire         l0_hit_p1,
    output wire         l0_s0_valid_p1,
    output wire [  3:0] l0_s0_off_p1,
    output wire         l0_s0_taken_p1,
    output wire         l0_s1_valid_p1,
    output wire [  3:0] l0_s1_off_p1,
    output wire         l0_s1_taken_p1,
    output wire [ 46:0] l0_s1_target_p1,
    output wire         l0_hit_p3,
    output wire [  4:0] l0_idx_p3
);

  // The shared files hold names for every unit, and a hash uses only some bits
  // of its arguments
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "akb_defs.vh"
  `include "akb_hash.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ENTRIES = AKB_L0_ENTRIES;
  localparam integer IDX_W = AKB_L0_IDX_W;
  localparam integer KEY_W = AKB_L0_KEY_W;
  localparam integer PC_W = AKB_PC_W;
  localparam integer LRU_W = ENTRIES - 1;
  localparam integer TYPE_W = 3;
  localparam integer REGION_W = AKB_REGION_W;

  // ---------------------------------------------------------------------------
  // Entry layout
  // ---------------------------------------------------------------------------
  localparam integer LE_PC_LSB = 0;
  localparam integer LE_KEY_LSB = LE_PC_LSB + PC_W;
  localparam integer LE_HART_BIT = LE_KEY_LSB + KEY_W;
  localparam integer LE_END_BIT = LE_HART_BIT + 1;
  localparam integer LE_S0V_BIT = LE_END_BIT + 1;
  localparam integer LE_S0OFF_LSB = LE_S0V_BIT + 1;
  localparam integer LE_S0CTR_LSB = LE_S0OFF_LSB + AKB_OFF_W;
  localparam integer LE_S0TGT_LSB = LE_S0CTR_LSB + AKB_CTR_W;
  localparam integer LE_S1TYP_LSB = LE_S0TGT_LSB + PC_W;
  localparam integer LE_S1OFF_LSB = LE_S1TYP_LSB + TYPE_W;
  localparam integer LE_S1CMP_BIT = LE_S1OFF_LSB + AKB_OFF_W;
  localparam integer LE_S1CTR_LSB = LE_S1CMP_BIT + 1;
  localparam integer LE_S1TGT_LSB = LE_S1CTR_LSB + AKB_CTR_W;
  localparam integer LE_NEXT_LSB = LE_S1TGT_LSB + PC_W;
  localparam integer LE_W = LE_NEXT_LSB + PC_W;

  localparam [AKB_CTR_W-1:0] CTR_WEAK_NT = 2'd1;
  localparam [AKB_CTR_W-1:0] CTR_WEAK_T = 2'd2;

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  reg     [ENTRIES*LE_W-1:0] l0_entries_q;
  wire    [        LE_W-1:0] l0_entry_q   [0:ENTRIES-1];
  reg     [     ENTRIES-1:0] l0_valid_q;
  reg     [       LRU_W-1:0] l0_lru_q;

  integer                    i;
  integer                    lvl;
  genvar e;
  integer               walk;
  integer               mark;

  // ===========================================================================
  // Hart and key context
  // ===========================================================================
  // Keys change only after a drain, so the hart and key part of every tag
  // compare is settled before the PC arrives.
  wire    [  KEY_W-1:0] l0_key_fold0 = akb_key_fold8(ctl_key0);
  wire    [  KEY_W-1:0] l0_key_fold1 = akb_key_fold8(ctl_key1);
  reg     [ENTRIES-1:0] l0_ctx0;
  reg     [ENTRIES-1:0] l0_ctx1;

  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      l0_ctx0[i] = l0_valid_q[i] & ~l0_entry_q[i][LE_HART_BIT]
                 & (l0_entry_q[i][LE_KEY_LSB+:KEY_W] == l0_key_fold0);
      l0_ctx1[i] = l0_valid_q[i] & l0_entry_q[i][LE_HART_BIT]
                 & (l0_entry_q[i][LE_KEY_LSB+:KEY_W] == l0_key_fold1);
    end
  end

  // ===========================================================================
  // P0 lookup
  // ===========================================================================
  wire               l0_lookup_p0 = pipe_valid_p0 & ~pipe_blank_p0;
  reg  [ENTRIES-1:0] l0_match_p0;
  reg  [   PC_W-1:0] l0_next_mux_p0;

  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      l0_match_p0[i] = (pipe_hart_p0 ? l0_ctx1[i] : l0_ctx0[i])
                     & (l0_entry_q[i][LE_PC_LSB+:PC_W] == pipe_pc_p0);
    end
  end

  // Each entry holds its next PC ready, so P0 is the compare and a one-hot mux
  always @* begin
    l0_next_mux_p0 = {PC_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      l0_next_mux_p0 = l0_next_mux_p0 | (l0_entry_q[i][LE_NEXT_LSB+:PC_W] & {PC_W{l0_match_p0[i]}});
    end
  end

  assign l0_hit_p0     = l0_lookup_p0 & (|l0_match_p0);
  assign l0_next_pc_p0 = l0_next_mux_p0;

  // ---------------------------------------------------------------------------
  // Hit entry for P1
  // ---------------------------------------------------------------------------
  wire [ENTRIES-1:0] l0_sel_p0 = l0_match_p0 & {ENTRIES{l0_lookup_p0}};
  reg  [   LE_W-1:0] l0_hit_entry_p0;
  reg  [  IDX_W-1:0] l0_hit_idx_p0;
  reg  [ENTRIES-1:0] l0_s1_present;

  // Slot 1 presence is decoded per entry ahead of the PC compare, so that the
  // hit selects one bit instead of a type to decode
  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      l0_s1_present[i] = (l0_entry_q[i][LE_S1TYP_LSB+:TYPE_W] != AKB_BR_NONE);
    end
  end

  always @* begin
    l0_hit_entry_p0 = {LE_W{1'b0}};
    l0_hit_idx_p0   = {IDX_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      l0_hit_entry_p0 = l0_hit_entry_p0 | (l0_entry_q[i] & {LE_W{l0_sel_p0[i]}});
      l0_hit_idx_p0   = l0_hit_idx_p0 | (i[IDX_W-1:0] & {IDX_W{l0_sel_p0[i]}});
    end
  end

  // ===========================================================================
  // P1 to P3 stages
  // ===========================================================================
  reg             l0_hit_p1_q;
  reg             l0_s0_valid_p1_q;
  reg [      3:0] l0_s0_off_p1_q;
  reg             l0_s0_taken_p1_q;
  reg             l0_s1_valid_p1_q;
  reg [      3:0] l0_s1_off_p1_q;
  reg             l0_s1_taken_p1_q;
  reg [ PC_W-1:0] l0_s1_target_p1_q;
  reg [IDX_W-1:0] l0_idx_p1_q;
  reg             l0_hit_p2_q;
  reg [IDX_W-1:0] l0_idx_p2_q;
  reg             l0_hit_p3_q;
  reg [IDX_W-1:0] l0_idx_p3_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l0_hit_p1_q      <= 1'b0;
      l0_s0_valid_p1_q <= 1'b0;
      l0_s0_off_p1_q   <= 4'd0;
      l0_s0_taken_p1_q <= 1'b0;
      l0_s1_valid_p1_q <= 1'b0;
      l0_s1_off_p1_q   <= 4'd0;
      l0_s1_taken_p1_q <= 1'b0;
      l0_idx_p1_q      <= {IDX_W{1'b0}};
      l0_hit_p2_q      <= 1'b0;
      l0_idx_p2_q      <= {IDX_W{1'b0}};
      l0_hit_p3_q      <= 1'b0;
      l0_idx_p3_q      <= {IDX_W{1'b0}};
    end else begin
      l0_hit_p1_q      <= l0_hit_p0;
      l0_s0_valid_p1_q <= l0_hit_entry_p0[LE_S0V_BIT];
      l0_s0_off_p1_q   <= l0_hit_entry_p0[LE_S0OFF_LSB+:AKB_OFF_W];
      l0_s0_taken_p1_q <= l0_hit_entry_p0[LE_S0CTR_LSB+1];
      l0_s1_valid_p1_q <= |(l0_sel_p0 & l0_s1_present);
      l0_s1_off_p1_q   <= l0_hit_entry_p0[LE_S1OFF_LSB+:AKB_OFF_W];
      l0_s1_taken_p1_q <= l0_hit_entry_p0[LE_S1CTR_LSB+1];
      l0_idx_p1_q      <= l0_hit_idx_p0;
      l0_hit_p2_q      <= l0_hit_p1_q;
      l0_idx_p2_q      <= l0_idx_p1_q;
      l0_hit_p3_q      <= l0_hit_p2_q;
      l0_idx_p3_q      <= l0_idx_p2_q;
    end
  end

  always @(posedge clk) begin
    l0_s1_target_p1_q <= l0_hit_entry_p0[LE_S1TGT_LSB+:PC_W];
  end

  assign l0_hit_p1       = l0_hit_p1_q;
  assign l0_s0_valid_p1  = l0_s0_valid_p1_q;
  assign l0_s0_off_p1    = l0_s0_off_p1_q;
  assign l0_s0_taken_p1  = l0_s0_taken_p1_q;
  assign l0_s1_valid_p1  = l0_s1_valid_p1_q;
  assign l0_s1_off_p1    = l0_s1_off_p1_q;
  assign l0_s1_taken_p1  = l0_s1_taken_p1_q;
  assign l0_s1_target_p1 = l0_s1_target_p1_q;
  assign l0_hit_p3       = l0_hit_p3_q;
  assign l0_idx_p3       = l0_idx_p3_q;

  // ===========================================================================
  // Commit register
  // ===========================================================================
  // The commit bus is registered before the search, so the update lands one
  // cycle after the commit. This keeps the redirect kill of the commit out of
  // the 32-entry search and entry write.
  reg                l0_cmt_valid_q;
  reg                l0_cmt_hart_q;
  reg [AKB_CE_W-1:0] l0_cmt_entry_q;
  reg [  2*PC_W-1:0] l0_cmt_target_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l0_cmt_valid_q <= 1'b0;
    end else begin
      l0_cmt_valid_q <= pipe_cmt_valid;
    end
  end

  always @(posedge clk) begin
    l0_cmt_hart_q   <= pipe_cmt_hart;
    l0_cmt_entry_q  <= pipe_cmt_entry;
    l0_cmt_target_q <= pipe_cmt_target;
  end

  // ===========================================================================
  // Commit search
  // ===========================================================================
  wire l0_cmt_p4 = l0_cmt_valid_q & ~l0_cmt_entry_q[AKB_CE_BLANK_BIT] & ~ctl_sweep;
  wire [PC_W-1:0] l0_cmt_pc_p4 = l0_cmt_entry_q[AKB_CE_PC_LSB+:PC_W];
  wire [PC_W-1:0] l0_cmt_next_p4 = l0_cmt_entry_q[AKB_CE_NEXT_LSB+:PC_W];
  wire [KEY_W-1:0] l0_cmt_key_p4 = l0_cmt_hart_q ? l0_key_fold1 : l0_key_fold0;

  reg [ENTRIES-1:0] l0_cmt_match_p4;
  reg [LE_W-1:0] l0_cmt_entry_p4;
  reg [IDX_W-1:0] l0_cmt_idx_p4;

  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      l0_cmt_match_p4[i] = (l0_cmt_hart_q ? l0_ctx1[i] : l0_ctx0[i])
                         & (l0_entry_q[i][LE_PC_LSB+:PC_W] == l0_cmt_pc_p4);
    end
  end

  always @* begin
    l0_cmt_entry_p4 = {LE_W{1'b0}};
    l0_cmt_idx_p4   = {IDX_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      l0_cmt_entry_p4 = l0_cmt_entry_p4 | (l0_entry_q[i] & {LE_W{l0_cmt_match_p4[i]}});
      l0_cmt_idx_p4   = l0_cmt_idx_p4 | (i[IDX_W-1:0] & {IDX_W{l0_cmt_match_p4[i]}});
    end
  end

  wire l0_cmt_hit_p4 = |l0_cmt_match_p4;
  wire l0_cmt_same_p4 = l0_cmt_hit_p4 & (l0_cmt_entry_p4[LE_NEXT_LSB+:PC_W] == l0_cmt_next_p4);

  // ---------------------------------------------------------------------------
  // Committed slots
  // ---------------------------------------------------------------------------
  wire [AKB_CS_W-1:0] l0_cs0_p4 = l0_cmt_entry_q[AKB_CE_SLOT_LSB+:AKB_CS_W];
  wire [AKB_CS_W-1:0] l0_cs1_p4 = l0_cmt_entry_q[AKB_CE_SLOT_LSB+AKB_CS_W+:AKB_CS_W];

  wire l0_s0_taken_p4 = l0_cs0_p4[AKB_CS_VALID_BIT] & l0_cs0_p4[AKB_CS_REACH_BIT]
                      & l0_cs0_p4[AKB_CS_TAKEN_BIT];
  wire l0_s1_taken_p4 = l0_cs1_p4[AKB_CS_VALID_BIT] & l0_cs1_p4[AKB_CS_REACH_BIT]
                      & l0_cs1_p4[AKB_CS_TAKEN_BIT];
  wire l0_s0_train_p4 = l0_cs0_p4[AKB_CS_VALID_BIT] & l0_cs0_p4[AKB_CS_REACH_BIT];
  wire l0_s1_train_p4 = l0_cs1_p4[AKB_CS_VALID_BIT] & l0_cs1_p4[AKB_CS_REACH_BIT]
                      & (l0_cs1_p4[AKB_CS_TYPE_LSB+:TYPE_W] == AKB_BR_COND);

  // ---------------------------------------------------------------------------
  // Entry built from the block
  // ---------------------------------------------------------------------------
  wire l0_blk_end_p4 = l0_cmt_entry_q[AKB_CE_BHIT_BIT]
                     & l0_cmt_entry_q[AKB_CE_BENT_LSB+AKB_BE_END_BIT];
  wire [TYPE_W-1:0] l0_blk_s1_type_p4 = l0_cs1_p4[AKB_CS_VALID_BIT]
                                      ? l0_cs1_p4[AKB_CS_TYPE_LSB+:TYPE_W] : AKB_BR_NONE;
  reg [LE_W-1:0] l0_blk_entry_p4;

  always @* begin
    l0_blk_entry_p4 = {LE_W{1'b0}};
    l0_blk_entry_p4[LE_PC_LSB+:PC_W] = l0_cmt_pc_p4;
    l0_blk_entry_p4[LE_KEY_LSB+:KEY_W] = l0_cmt_key_p4;
    l0_blk_entry_p4[LE_HART_BIT] = l0_cmt_hart_q;
    l0_blk_entry_p4[LE_END_BIT] = l0_blk_end_p4;
    l0_blk_entry_p4[LE_S0V_BIT] = l0_cs0_p4[AKB_CS_VALID_BIT];
    l0_blk_entry_p4[LE_S0OFF_LSB+:AKB_OFF_W] = l0_cs0_p4[AKB_CS_OFF_LSB+:AKB_OFF_W];
    l0_blk_entry_p4[LE_S0CTR_LSB+:AKB_CTR_W] = l0_s0_taken_p4 ? CTR_WEAK_T : CTR_WEAK_NT;
    l0_blk_entry_p4[LE_S0TGT_LSB+:PC_W] = l0_cmt_target_q[0+:PC_W];
    l0_blk_entry_p4[LE_S1TYP_LSB+:TYPE_W] = l0_blk_s1_type_p4;
    l0_blk_entry_p4[LE_S1OFF_LSB+:AKB_OFF_W] = l0_cs1_p4[AKB_CS_OFF_LSB+:AKB_OFF_W];
    l0_blk_entry_p4[LE_S1CMP_BIT] = l0_cs1_p4[AKB_CS_CMP_BIT];
    l0_blk_entry_p4[LE_S1CTR_LSB+:AKB_CTR_W] = l0_s1_taken_p4 ? CTR_WEAK_T : CTR_WEAK_NT;
    l0_blk_entry_p4[LE_S1TGT_LSB+:PC_W] = l0_cmt_target_q[PC_W+:PC_W];
  end

  // ---------------------------------------------------------------------------
  // Counter update of a hit entry
  // ---------------------------------------------------------------------------
  wire [AKB_CTR_W-1:0] l0_s0_ctr_p4 = l0_cmt_entry_p4[LE_S0CTR_LSB+:AKB_CTR_W];
  wire [AKB_CTR_W-1:0] l0_s1_ctr_p4 = l0_cmt_entry_p4[LE_S1CTR_LSB+:AKB_CTR_W];
  reg  [AKB_CTR_W-1:0] l0_s0_ctr_new_p4;
  reg  [AKB_CTR_W-1:0] l0_s1_ctr_new_p4;
  reg  [     LE_W-1:0] l0_upd_entry_p4;

  always @* begin
    l0_s0_ctr_new_p4 = l0_s0_ctr_p4;
    if (l0_s0_train_p4) begin
      if (l0_cs0_p4[AKB_CS_TAKEN_BIT] && (l0_s0_ctr_p4 != 2'd3)) begin
        l0_s0_ctr_new_p4 = l0_s0_ctr_p4 + 2'd1;
      end else if (!l0_cs0_p4[AKB_CS_TAKEN_BIT] && (l0_s0_ctr_p4 != 2'd0)) begin
        l0_s0_ctr_new_p4 = l0_s0_ctr_p4 - 2'd1;
      end
    end
  end

  always @* begin
    l0_s1_ctr_new_p4 = l0_s1_ctr_p4;
    if (l0_s1_train_p4) begin
      if (l0_cs1_p4[AKB_CS_TAKEN_BIT] && (l0_s1_ctr_p4 != 2'd3)) begin
        l0_s1_ctr_new_p4 = l0_s1_ctr_p4 + 2'd1;
      end else if (!l0_cs1_p4[AKB_CS_TAKEN_BIT] && (l0_s1_ctr_p4 != 2'd0)) begin
        l0_s1_ctr_new_p4 = l0_s1_ctr_p4 - 2'd1;
      end
    end
  end

  always @* begin
    l0_upd_entry_p4                          = l0_cmt_entry_p4;
    l0_upd_entry_p4[LE_S0CTR_LSB+:AKB_CTR_W] = l0_s0_ctr_new_p4;
    l0_upd_entry_p4[LE_S1CTR_LSB+:AKB_CTR_W] = l0_s1_ctr_new_p4;
  end

  // ---------------------------------------------------------------------------
  // Next PC of the written entry
  // ---------------------------------------------------------------------------
  // The next PC is worked out for both candidate entries and picked by the hit
  // compare. Taken after the pick, it missed the clock behind the compare.
  function [PC_W-1:0] l0_next_of;
    input [LE_W-1:0] entry;
    input [REGION_W-1:0] region;
    reg [REGION_W-1:0] region_inc;
    reg [AKB_OFF_W:0] fall_off;
    reg [TYPE_W-1:0] s1_type;
    reg s1_present;
    begin
      region_inc = region + 1'b1;
      fall_off   = {1'b0, entry[LE_S1OFF_LSB+:AKB_OFF_W]} + (entry[LE_S1CMP_BIT] ? 5'd1 : 5'd2);
      s1_type    = entry[LE_S1TYP_LSB+:TYPE_W];
      s1_present = (s1_type != AKB_BR_NONE);
      if (entry[LE_S0V_BIT] && entry[LE_S0CTR_LSB+1]) begin
        l0_next_of = entry[LE_S0TGT_LSB+:PC_W];
      end else if (s1_present && ((s1_type != AKB_BR_COND) || entry[LE_S1CTR_LSB+1])) begin
        l0_next_of = entry[LE_S1TGT_LSB+:PC_W];
      end else if (s1_present && entry[LE_END_BIT]) begin
        l0_next_of = {fall_off[AKB_OFF_W] ? region_inc : region, fall_off[AKB_OFF_W-1:0]};
      end else begin
        l0_next_of = {region_inc, {AKB_OFF_W{1'b0}}};
      end
    end
  endfunction

  wire [LE_W-1:0] l0_new_base_p4 = l0_cmt_same_p4 ? l0_upd_entry_p4 : l0_blk_entry_p4;
  wire [REGION_W-1:0] l0_region_p4 = l0_cmt_pc_p4[PC_W-1:AKB_OFF_W];
  wire [PC_W-1:0] l0_upd_next_p4 = l0_next_of(l0_upd_entry_p4, l0_region_p4);
  wire [PC_W-1:0] l0_blk_next_p4 = l0_next_of(l0_blk_entry_p4, l0_region_p4);
  wire [PC_W-1:0] l0_new_next_p4 = l0_cmt_same_p4 ? l0_upd_next_p4 : l0_blk_next_p4;

  reg [LE_W-1:0] l0_new_entry_p4;

  always @* begin
    l0_new_entry_p4                    = l0_new_base_p4;
    l0_new_entry_p4[LE_NEXT_LSB+:PC_W] = l0_new_next_p4;
  end

  // ===========================================================================
  // Replacement
  // ===========================================================================
  // Tree node n has children 2n+1 and 2n+2. A node bit of zero sends the
  // victim walk to the lower-numbered child, and a touch points every node on
  // its path away from the touched entry.
  reg [IDX_W-1:0] l0_victim_p4;
  reg [LRU_W-1:0] l0_lru_touch_p4;

  always @* begin
    walk = 0;
    for (lvl = 0; lvl < IDX_W; lvl = lvl + 1) begin
      l0_victim_p4[IDX_W-1-lvl] = l0_lru_q[walk];
      walk = 2 * walk + 1 + (l0_lru_q[walk] ? 1 : 0);
    end
  end

  wire l0_wr_p4 = l0_cmt_p4 & (l0_cmt_hit_p4 | l0_s0_taken_p4 | l0_s1_taken_p4);
  wire [IDX_W-1:0] l0_wr_idx_p4 = l0_cmt_hit_p4 ? l0_cmt_idx_p4 : l0_victim_p4;

  always @* begin
    l0_lru_touch_p4 = l0_lru_q;
    mark = 0;
    for (lvl = 0; lvl < IDX_W; lvl = lvl + 1) begin
      l0_lru_touch_p4[mark] = ~l0_wr_idx_p4[IDX_W-1-lvl];
      mark = 2 * mark + 1 + (l0_wr_idx_p4[IDX_W-1-lvl] ? 1 : 0);
    end
  end

  // ===========================================================================
  // State update
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l0_valid_q <= {ENTRIES{1'b0}};
      l0_lru_q   <= {LRU_W{1'b0}};
    end else if (ctl_sweep) begin
      l0_valid_q <= {ENTRIES{1'b0}};
      l0_lru_q   <= {LRU_W{1'b0}};
    end else if (l0_wr_p4) begin
      l0_valid_q[l0_wr_idx_p4] <= 1'b1;
      l0_lru_q <= l0_lru_touch_p4;
    end
  end

  // Entries are flops with no reset. Only the valid bits guard them.
  always @(posedge clk) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (l0_wr_p4 && (l0_wr_idx_p4 == i[IDX_W-1:0])) begin
        l0_entries_q[i*LE_W+:LE_W] <= l0_new_entry_p4;
      end
    end
  end

  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      assign l0_entry_q[e] = l0_entries_q[e*LE_W+:LE_W];
    end
  endgenerate

endmodule
