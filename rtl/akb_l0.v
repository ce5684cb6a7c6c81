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
    input  wire [  1:0] pipe_valid_p0,
    input  wire         pipe_hart_p0,
    input  wire [187:0] pipe_hart_pc_p0,
    input  wire         pipe_blank_p0,
    input  wire [  1:0] pipe_cmt_valid,
    input  wire         pipe_cmt_hart,
    /* verilator lint_off UNUSEDSIGNAL */
    // The L0 reads only the block, BTB and slot fields of the commit entry
    input  wire [683:0] pipe_cmt_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [187:0] pipe_cmt_target,
    input  wire [  1:0] ftq_rd_valid_rd,
    output wire [  1:0] l0_hit_p0,
    output wire [ 93:0] l0_next_pc_p0,
    output wire [  1:0] l0_an_valid_p0,
    output wire [ 93:0] l0_an_pc_p0,
    output wire         l0_a_leave_p0,
    output wire [  1:0] l0_hit_p1,
    output wire [  1:0] l0_s0_valid_p1,
    output wire [  7:0] l0_s0_off_p1,
    output wire [  1:0] l0_s0_taken_p1,
    output wire [  1:0] l0_s1_valid_p1,
    output wire [  7:0] l0_s1_off_p1,
    output wire [  1:0] l0_s1_taken_p1,
    output wire [ 93:0] l0_s1_target_p1,
    output wire [  1:0] l0_hit_p3,
    output wire [  9:0] l0_idx_p3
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
  localparam integer HALF = ENTRIES / 2;
  localparam integer TYPE_W = 3;
  localparam integer REGION_W = AKB_REGION_W;
  localparam integer LANES = AKB_LANES;
  localparam integer CE_W = AKB_CE_W;
  localparam integer TGT_W = AKB_SLOTS * PC_W;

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
  // The after-next PC is kept apart from the entry, because the record writes
  // it at another index than the entry update of the same lane.
  reg     [   ENTRIES*LE_W-1:0] l0_entries_q;
  wire    [           LE_W-1:0] l0_entry_q     [0:ENTRIES-1];
  reg     [   ENTRIES*PC_W-1:0] l0_an_pcs_q;
  wire    [           PC_W-1:0] l0_an_pc_q     [0:ENTRIES-1];
  reg     [        ENTRIES-1:0] l0_valid_q;
  reg     [        ENTRIES-1:0] l0_an_valid_q;
  wire    [        ENTRIES-1:0] l0_an_live;
  reg     [          LRU_W-1:0] l0_lru_q;
  reg     [      AKB_HARTS-1:0] l0_rec_valid_q;
  reg     [AKB_HARTS*IDX_W-1:0] l0_rec_idx_q;

  integer                       i;
  integer                       l;
  genvar e;
  genvar ln;

  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      assign l0_entry_q[e] = l0_entries_q[e*LE_W+:LE_W];
      assign l0_an_pc_q[e] = l0_an_pcs_q[e*PC_W+:PC_W];
    end
  endgenerate

  // ===========================================================================
  // Helpers
  // ===========================================================================
  // Next PC of an entry held in the block's region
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

  function [AKB_CTR_W-1:0] l0_step;
    input [AKB_CTR_W-1:0] counter;
    input train;
    input taken;
    begin
      l0_step = counter;
      if (train && taken && (counter != 2'd3)) begin
        l0_step = counter + 2'd1;
      end else if (train && !taken && (counter != 2'd0)) begin
        l0_step = counter - 2'd1;
      end
    end
  endfunction

  // Counter steps of a hit whose next PC agrees, with the next PC they give
  function [LE_W-1:0] l0_advance;
    input [LE_W-1:0] entry;
    input [3:0] train;
    input [REGION_W-1:0] region;
    begin
      l0_advance = entry;
      l0_advance[LE_S0CTR_LSB+:AKB_CTR_W] =
          l0_step(entry[LE_S0CTR_LSB+:AKB_CTR_W], train[0], train[1]);
      l0_advance[LE_S1CTR_LSB+:AKB_CTR_W] =
          l0_step(entry[LE_S1CTR_LSB+:AKB_CTR_W], train[2], train[3]);
      l0_advance[LE_NEXT_LSB+:PC_W] = l0_next_of(l0_advance, region);
    end
  endfunction

  // Tree node n has children 2n+1 and 2n+2. A node bit of zero sends the
  // victim walk to the lower-numbered child. The walks below the two children
  // of the root are kept apart, because lane 1 needs the one that lane 0 did
  // not touch.
  function [IDX_W-2:0] l0_half_victim_of;
    input [LRU_W-1:0] tree;
    input integer root;
    integer level;
    integer node;
    begin
      node = root;
      l0_half_victim_of = {(IDX_W - 1) {1'b0}};
      for (level = 1; level < IDX_W; level = level + 1) begin
        l0_half_victim_of[IDX_W-1-level] = tree[node];
        node = 2 * node + 1 + (tree[node] ? 1 : 0);
      end
    end
  endfunction

  // The same walk one-hot over the half, each entry's path compared at once
  function [HALF-1:0] l0_half_hot_of;
    input [LRU_W-1:0] tree;
    input integer root;
    integer entry;
    integer level;
    integer node;
    reg [IDX_W-1:0] idx;
    begin
      l0_half_hot_of = {HALF{1'b0}};
      for (entry = 0; entry < HALF; entry = entry + 1) begin
        idx = entry[IDX_W-1:0];
        node = root;
        l0_half_hot_of[entry] = 1'b1;
        for (level = 1; level < IDX_W; level = level + 1) begin
          l0_half_hot_of[entry] = l0_half_hot_of[entry] & (tree[node] == idx[IDX_W-1-level]);
          node = 2 * node + 1 + (idx[IDX_W-1-level] ? 1 : 0);
        end
      end
    end
  endfunction

  // A touch points every node on the path away from the touched entry
  function [LRU_W-1:0] l0_touch_of;
    input [LRU_W-1:0] tree;
    input [IDX_W-1:0] idx;
    integer level;
    integer node;
    begin
      l0_touch_of = tree;
      node = 0;
      for (level = 0; level < IDX_W; level = level + 1) begin
        l0_touch_of[node] = ~idx[IDX_W-1-level];
        node = 2 * node + 1 + (idx[IDX_W-1-level] ? 1 : 0);
      end
    end
  endfunction

  // ===========================================================================
  // Hart and key context
  // ===========================================================================
  // Keys change only after a drain, so the hart and key part of every tag
  // compare is settled before the PC arrives.
  wire [  KEY_W-1:0] l0_key_fold0 = akb_key_fold8(ctl_key0);
  wire [  KEY_W-1:0] l0_key_fold1 = akb_key_fold8(ctl_key1);
  reg  [ENTRIES-1:0] l0_ctx0;
  reg  [ENTRIES-1:0] l0_ctx1;

  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      l0_ctx0[i] = l0_valid_q[i] & ~l0_entry_q[i][LE_HART_BIT]
                 & (l0_entry_q[i][LE_KEY_LSB+:KEY_W] == l0_key_fold0);
      l0_ctx1[i] = l0_valid_q[i] & l0_entry_q[i][LE_HART_BIT]
                 & (l0_entry_q[i][LE_KEY_LSB+:KEY_W] == l0_key_fold1);
    end
  end

  // Slot 1 presence is decoded per entry ahead of the PC compare, so that the
  // hit selects one bit instead of a type to decode
  reg [ENTRIES-1:0] l0_s1_present;

  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      l0_s1_present[i] = (l0_entry_q[i][LE_S1TYP_LSB+:TYPE_W] != AKB_BR_NONE);
    end
  end

  // ===========================================================================
  // P0 match ports
  // ===========================================================================
  reg  [LANES*ENTRIES-1:0] l0_match_p0;
  reg  [   LANES*PC_W-1:0] l0_next_mux_p0;
  reg  [   LANES*PC_W-1:0] l0_an_mux_p0;
  reg  [        LANES-1:0] l0_an_hit_p0;
  reg  [   LANES*LE_W-1:0] l0_hit_entry_p0;
  reg  [  LANES*IDX_W-1:0] l0_hit_idx_p0;
  reg  [        LANES-1:0] l0_s1_hit_p0;
  wire [        LANES-1:0] l0_lookup_p0 = pipe_valid_p0 & {LANES{~pipe_blank_p0}};

  // Each entry holds its next PC ready, so P0 is the compare and a one-hot mux.
  // Both harts' pairs are compared, and the hart pick selects the matches,
  // because the pick waits for the redirect acceptance of the FTQ and a
  // compare behind it missed the clock at the PC registers of akb_pipe.
  reg  [LANES*ENTRIES-1:0] l0_match0_p0;
  reg  [LANES*ENTRIES-1:0] l0_match1_p0;

  always @* begin
    for (l = 0; l < LANES; l = l + 1) begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        l0_match0_p0[l*ENTRIES+i] = l0_ctx0[i]
            & (l0_entry_q[i][LE_PC_LSB+:PC_W] == pipe_hart_pc_p0[l*PC_W+:PC_W]);
        l0_match1_p0[l*ENTRIES+i] = l0_ctx1[i]
            & (l0_entry_q[i][LE_PC_LSB+:PC_W] == pipe_hart_pc_p0[(LANES+l)*PC_W+:PC_W]);
      end
    end
  end

  always @* begin
    l0_match_p0 = pipe_hart_p0 ? l0_match1_p0 : l0_match0_p0;
    for (l = 0; l < LANES; l = l + 1) begin
      l0_next_mux_p0[l*PC_W+:PC_W]  = {PC_W{1'b0}};
      l0_an_mux_p0[l*PC_W+:PC_W]    = {PC_W{1'b0}};
      l0_hit_entry_p0[l*LE_W+:LE_W] = {LE_W{1'b0}};
      l0_hit_idx_p0[l*IDX_W+:IDX_W] = {IDX_W{1'b0}};
      l0_an_hit_p0[l]               = 1'b0;
      l0_s1_hit_p0[l]               = 1'b0;
      for (i = 0; i < ENTRIES; i = i + 1) begin
        l0_next_mux_p0[l*PC_W+:PC_W] = l0_next_mux_p0[l*PC_W+:PC_W]
            | (l0_entry_q[i][LE_NEXT_LSB+:PC_W] & {PC_W{l0_match_p0[l*ENTRIES+i]}});
        l0_an_mux_p0[l*PC_W+:PC_W] = l0_an_mux_p0[l*PC_W+:PC_W]
            | (l0_an_pc_q[i] & {PC_W{l0_match_p0[l*ENTRIES+i]}});
        l0_an_hit_p0[l] = l0_an_hit_p0[l] | (l0_an_live[i] & l0_match_p0[l*ENTRIES+i]);
        l0_hit_entry_p0[l*LE_W+:LE_W] = l0_hit_entry_p0[l*LE_W+:LE_W]
            | (l0_entry_q[i] & {LE_W{l0_match_p0[l*ENTRIES+i] & l0_lookup_p0[l]}});
        l0_hit_idx_p0[l*IDX_W+:IDX_W] = l0_hit_idx_p0[l*IDX_W+:IDX_W]
            | (i[IDX_W-1:0] & {IDX_W{l0_match_p0[l*ENTRIES+i] & l0_lookup_p0[l]}});
        l0_s1_hit_p0[l] = l0_s1_hit_p0[l] | (l0_s1_present[i] & l0_match_p0[l*ENTRIES+i]);
      end
    end
  end

  reg [LANES-1:0] l0_any_p0;

  always @* begin
    for (l = 0; l < LANES; l = l + 1) begin
      l0_any_p0[l] = |l0_match_p0[l*ENTRIES+:ENTRIES];
    end
  end

  assign l0_hit_p0      = l0_lookup_p0 & l0_any_p0;
  assign l0_next_pc_p0  = l0_next_mux_p0;
  assign l0_an_valid_p0 = l0_lookup_p0 & l0_an_hit_p0;
  assign l0_an_pc_p0    = l0_an_mux_p0;

  // A leaves B's path
  //
  // Each entry's next PC is compared with both harts' candidate B beside the
  // tag compares, and each hart's port 0 matches are reduced before the hart
  // pick selects, so the flag arrives with the hit. A compare behind the
  // selected next PC would lengthen the path to the PC registers of akb_pipe.
  reg [ENTRIES-1:0] l0_leave0_p0;
  reg [ENTRIES-1:0] l0_leave1_p0;

  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      l0_leave0_p0[i] = l0_match0_p0[i]
          & (l0_entry_q[i][LE_NEXT_LSB+:PC_W] != pipe_hart_pc_p0[PC_W+:PC_W]);
      l0_leave1_p0[i] = l0_match1_p0[i]
          & (l0_entry_q[i][LE_NEXT_LSB+:PC_W] != pipe_hart_pc_p0[(LANES+1)*PC_W+:PC_W]);
    end
  end

  assign l0_a_leave_p0 = l0_lookup_p0[0] & (pipe_hart_p0 ? (|l0_leave1_p0) : (|l0_leave0_p0));

  // ===========================================================================
  // P1 to P3 stages
  // ===========================================================================
  reg [LANES-1:0] l0_hit_p1_q;
  reg [LANES-1:0] l0_s0_valid_p1_q;
  reg [LANES*4-1:0] l0_s0_off_p1_q;
  reg [LANES-1:0] l0_s0_taken_p1_q;
  reg [LANES-1:0] l0_s1_valid_p1_q;
  reg [LANES*4-1:0] l0_s1_off_p1_q;
  reg [LANES-1:0] l0_s1_taken_p1_q;
  reg [LANES*PC_W-1:0] l0_s1_target_p1_q;
  reg [LANES*IDX_W-1:0] l0_idx_p1_q;
  reg [LANES-1:0] l0_hit_p2_q;
  reg [LANES*IDX_W-1:0] l0_idx_p2_q;
  reg [LANES-1:0] l0_hit_p3_q;
  reg [LANES*IDX_W-1:0] l0_idx_p3_q;

  // A hit entry is all zero without a match, so its slot fields need no gate
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l0_hit_p1_q      <= {LANES{1'b0}};
      l0_s0_valid_p1_q <= {LANES{1'b0}};
      l0_s0_off_p1_q   <= {LANES * 4{1'b0}};
      l0_s0_taken_p1_q <= {LANES{1'b0}};
      l0_s1_valid_p1_q <= {LANES{1'b0}};
      l0_s1_off_p1_q   <= {LANES * 4{1'b0}};
      l0_s1_taken_p1_q <= {LANES{1'b0}};
      l0_idx_p1_q      <= {LANES * IDX_W{1'b0}};
      l0_hit_p2_q      <= {LANES{1'b0}};
      l0_idx_p2_q      <= {LANES * IDX_W{1'b0}};
      l0_hit_p3_q      <= {LANES{1'b0}};
      l0_idx_p3_q      <= {LANES * IDX_W{1'b0}};
    end else begin
      for (l = 0; l < LANES; l = l + 1) begin
        l0_hit_p1_q[l]              <= l0_hit_p0[l];
        l0_s0_valid_p1_q[l]         <= l0_hit_entry_p0[l*LE_W+LE_S0V_BIT];
        l0_s0_off_p1_q[l*4+:4]      <= l0_hit_entry_p0[l*LE_W+LE_S0OFF_LSB+:AKB_OFF_W];
        l0_s0_taken_p1_q[l]         <= l0_hit_entry_p0[l*LE_W+LE_S0CTR_LSB+1];
        l0_s1_valid_p1_q[l]         <= l0_s1_hit_p0[l] & l0_lookup_p0[l];
        l0_s1_off_p1_q[l*4+:4]      <= l0_hit_entry_p0[l*LE_W+LE_S1OFF_LSB+:AKB_OFF_W];
        l0_s1_taken_p1_q[l]         <= l0_hit_entry_p0[l*LE_W+LE_S1CTR_LSB+1];
        l0_idx_p1_q[l*IDX_W+:IDX_W] <= l0_hit_idx_p0[l*IDX_W+:IDX_W];
      end
      l0_hit_p2_q <= l0_hit_p1_q;
      l0_idx_p2_q <= l0_idx_p1_q;
      l0_hit_p3_q <= l0_hit_p2_q;
      l0_idx_p3_q <= l0_idx_p2_q;
    end
  end

  always @(posedge clk) begin
    for (l = 0; l < LANES; l = l + 1) begin
      l0_s1_target_p1_q[l*PC_W+:PC_W] <= l0_hit_entry_p0[l*LE_W+LE_S1TGT_LSB+:PC_W];
    end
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
  reg [      LANES-1:0] l0_cmt_valid_q;
  reg                   l0_cmt_hart_q;
  reg [      KEY_W-1:0] l0_cmt_key_q;
  reg [ LANES*CE_W-1:0] l0_cmt_entry_q;
  reg [LANES*TGT_W-1:0] l0_cmt_target_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l0_cmt_valid_q <= {LANES{1'b0}};
    end else begin
      l0_cmt_valid_q <= pipe_cmt_valid;
    end
  end

  wire [KEY_W-1:0] l0_cmt_key_p3 = pipe_cmt_hart ? l0_key_fold1 : l0_key_fold0;

  always @(posedge clk) begin
    l0_cmt_hart_q   <= pipe_cmt_hart;
    l0_cmt_key_q    <= l0_cmt_key_p3;
    l0_cmt_entry_q  <= pipe_cmt_entry;
    l0_cmt_target_q <= pipe_cmt_target;
  end

  // ===========================================================================
  // Committed blocks
  // ===========================================================================
  wire [KEY_W-1:0] l0_cmt_key_p4 = l0_cmt_key_q;
  reg [ENTRIES-1:0] l0_cmt_ctx_q;
  wire [ENTRIES-1:0] l0_cmt_ctx_p4 = l0_cmt_ctx_q;

  wire [LANES-1:0] l0_cmt_p4;
  wire [LANES-1:0] l0_cmt_taken_p4;
  wire [LANES*PC_W-1:0] l0_cmt_pc_p4;
  wire [LANES*PC_W-1:0] l0_cmt_next_p4;
  wire [LANES*LE_W-1:0] l0_blk_entry_p4;
  wire [LANES*4-1:0] l0_train_p4;

  generate
    for (ln = 0; ln < LANES; ln = ln + 1) begin : g_block
      wire [    CE_W-1:0] entry = l0_cmt_entry_q[ln*CE_W+:CE_W];
      wire [AKB_CS_W-1:0] slot0 = entry[AKB_CE_SLOT_LSB+:AKB_CS_W];
      wire [AKB_CS_W-1:0] slot1 = entry[AKB_CE_SLOT_LSB+AKB_CS_W+:AKB_CS_W];
      wire                taken0;
      wire                taken1;
      wire                train0;
      wire                train1;
      wire                end_flag;
      wire [  TYPE_W-1:0] s1_type;
      reg  [    LE_W-1:0] built;

      assign l0_cmt_p4[ln] = l0_cmt_valid_q[ln] & ~entry[AKB_CE_BLANK_BIT] & ~ctl_sweep;
      assign l0_cmt_pc_p4[ln*PC_W+:PC_W] = entry[AKB_CE_PC_LSB+:PC_W];
      assign l0_cmt_next_p4[ln*PC_W+:PC_W] = entry[AKB_CE_NEXT_LSB+:PC_W];

      assign taken0 = slot0[AKB_CS_VALID_BIT] & slot0[AKB_CS_REACH_BIT] & slot0[AKB_CS_TAKEN_BIT];
      assign taken1 = slot1[AKB_CS_VALID_BIT] & slot1[AKB_CS_REACH_BIT] & slot1[AKB_CS_TAKEN_BIT];
      assign train0 = slot0[AKB_CS_VALID_BIT] & slot0[AKB_CS_REACH_BIT];
      assign train1 = slot1[AKB_CS_VALID_BIT] & slot1[AKB_CS_REACH_BIT]
                    & (slot1[AKB_CS_TYPE_LSB+:TYPE_W] == AKB_BR_COND);
      assign l0_cmt_taken_p4[ln] = taken0 | taken1;
      assign l0_train_p4[ln*4+:4] = {
        slot1[AKB_CS_TAKEN_BIT], train1, slot0[AKB_CS_TAKEN_BIT], train0
      };

      // Entry written from the block
      assign end_flag = entry[AKB_CE_BHIT_BIT] & entry[AKB_CE_BENT_LSB+AKB_BE_END_BIT];
      assign s1_type = slot1[AKB_CS_VALID_BIT] ? slot1[AKB_CS_TYPE_LSB+:TYPE_W] : AKB_BR_NONE;

      always @* begin
        built = {LE_W{1'b0}};
        built[LE_PC_LSB+:PC_W] = entry[AKB_CE_PC_LSB+:PC_W];
        built[LE_KEY_LSB+:KEY_W] = l0_cmt_key_p4;
        built[LE_HART_BIT] = l0_cmt_hart_q;
        built[LE_END_BIT] = end_flag;
        built[LE_S0V_BIT] = slot0[AKB_CS_VALID_BIT];
        built[LE_S0OFF_LSB+:AKB_OFF_W] = slot0[AKB_CS_OFF_LSB+:AKB_OFF_W];
        built[LE_S0CTR_LSB+:AKB_CTR_W] = taken0 ? CTR_WEAK_T : CTR_WEAK_NT;
        built[LE_S0TGT_LSB+:PC_W] = l0_cmt_target_q[ln*TGT_W+:PC_W];
        built[LE_S1TYP_LSB+:TYPE_W] = s1_type;
        built[LE_S1OFF_LSB+:AKB_OFF_W] = slot1[AKB_CS_OFF_LSB+:AKB_OFF_W];
        built[LE_S1CMP_BIT] = slot1[AKB_CS_CMP_BIT];
        built[LE_S1CTR_LSB+:AKB_CTR_W] = taken1 ? CTR_WEAK_T : CTR_WEAK_NT;
        built[LE_S1TGT_LSB+:PC_W] = l0_cmt_target_q[ln*TGT_W+PC_W+:PC_W];
        built[LE_NEXT_LSB+:PC_W] = l0_next_of(built, entry[AKB_CE_PC_LSB+AKB_OFF_W+:REGION_W]);
      end

      assign l0_blk_entry_p4[ln*LE_W+:LE_W] = built;
    end
  endgenerate

  // ===========================================================================
  // Lane 0 update
  // ===========================================================================
  // Every entry's next PC is compared with the committed one beside the tag
  // compare, so that the agreement of the hit entry does not wait for its
  // select.
  reg [ENTRIES-1:0] l0_match0_p4;
  reg [ENTRIES-1:0] l0_next_eq0_p4;
  reg [   LE_W-1:0] l0_old0_p4;
  reg [  IDX_W-1:0] l0_idx0_p4;

  always @* begin
    l0_old0_p4 = {LE_W{1'b0}};
    l0_idx0_p4 = {IDX_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      l0_match0_p4[i] = l0_cmt_ctx_p4[i] & (l0_entry_q[i][LE_PC_LSB+:PC_W] == l0_cmt_pc_p4[0+:PC_W]);
      l0_next_eq0_p4[i] = (l0_entry_q[i][LE_NEXT_LSB+:PC_W] == l0_cmt_next_p4[0+:PC_W]);
      l0_old0_p4 = l0_old0_p4 | (l0_entry_q[i] & {LE_W{l0_match0_p4[i]}});
      l0_idx0_p4 = l0_idx0_p4 | (i[IDX_W-1:0] & {IDX_W{l0_match0_p4[i]}});
    end
  end

  wire l0_hit0_p4 = l0_cmt_p4[0] & (|l0_match0_p4);
  wire [PC_W-1:0] l0_old_next0_p4 = l0_old0_p4[LE_NEXT_LSB+:PC_W];
  wire l0_same0_p4 = l0_hit0_p4 & (|(l0_match0_p4 & l0_next_eq0_p4));

  // The next PC is worked out for the stepped and the built entry and picked
  // by the compare, because taken after the pick it missed the clock behind
  // the compare.
  wire [LE_W-1:0] l0_step0_p4 = l0_advance(
      l0_old0_p4, l0_train_p4[0+:4], l0_cmt_pc_p4[AKB_OFF_W+:REGION_W]
  );

  wire [LE_W-1:0] l0_new0_p4 = l0_same0_p4 ? l0_step0_p4 : l0_blk_entry_p4[0+:LE_W];
  wire l0_wr0_p4 = l0_cmt_p4[0] & (l0_hit0_p4 | l0_cmt_taken_p4[0]);
  wire [IDX_W-2:0] l0_victim_lo_p4 = l0_half_victim_of(l0_lru_q, 1);
  wire [IDX_W-2:0] l0_victim_hi_p4 = l0_half_victim_of(l0_lru_q, 2);
  wire [HALF-1:0] l0_hot_lo_p4 = l0_half_hot_of(l0_lru_q, 1);
  wire [HALF-1:0] l0_hot_hi_p4 = l0_half_hot_of(l0_lru_q, 2);
  wire [IDX_W-1:0] l0_victim0_p4 = {l0_lru_q[0], l0_lru_q[0] ? l0_victim_hi_p4 : l0_victim_lo_p4};
  wire [ENTRIES-1:0] l0_victim_hot0_p4 = l0_lru_q[0] ? {l0_hot_hi_p4, {HALF{1'b0}}}
                                                   : {{HALF{1'b0}}, l0_hot_lo_p4};
  wire [IDX_W-1:0] l0_wr_idx0_p4 = l0_hit0_p4 ? l0_idx0_p4 : l0_victim0_p4;
  wire l0_keep0_p4 = l0_same0_p4 & (l0_step0_p4[LE_NEXT_LSB+:PC_W] == l0_old_next0_p4);

  // ===========================================================================
  // Lane 1 update
  // ===========================================================================
  // Lane 1 searches the entries as lane 0 leaves them. The two blocks of a
  // pair lie in different halves, so lane 1's PC never matches the entry that
  // lane 0 writes, and lane 0's write can only take away the entry that lane 1
  // would find. The checker asserts the halves.
  wire [PC_W-1:0] l0_next1_p4 = l0_cmt_next_p4[PC_W+:PC_W];
  wire [REGION_W-1:0] l0_region1_p4 = l0_cmt_pc_p4[PC_W+AKB_OFF_W+:REGION_W];
  reg [ENTRIES-1:0] l0_tag1_p4;
  reg [ENTRIES-1:0] l0_next_eq1_p4;
  reg [LE_W-1:0] l0_found1_p4;
  reg [IDX_W-1:0] l0_found_idx1_p4;

  // Tags are unique, so lane 1's tag matches at most one entry, and the
  // select runs on that match alone. Whether lane 0 writes the same entry
  // (its match on a hit, the victim otherwise) is worked out beside it and
  // only clears the found flag, which keeps lane 0's hit off the select.
  always @* begin
    l0_found1_p4     = {LE_W{1'b0}};
    l0_found_idx1_p4 = {IDX_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      l0_tag1_p4[i] = l0_cmt_ctx_p4[i]
                    & (l0_entry_q[i][LE_PC_LSB+:PC_W] == l0_cmt_pc_p4[PC_W+:PC_W]);
      l0_next_eq1_p4[i] = (l0_entry_q[i][LE_NEXT_LSB+:PC_W] == l0_next1_p4);
      l0_found1_p4 = l0_found1_p4 | (l0_entry_q[i] & {LE_W{l0_tag1_p4[i]}});
      l0_found_idx1_p4 = l0_found_idx1_p4 | (i[IDX_W-1:0] & {IDX_W{l0_tag1_p4[i]}});
    end
  end

  wire l0_lost_hit1_p4 = |(l0_tag1_p4 & l0_match0_p4);
  wire l0_lost_miss1_p4 = |(l0_tag1_p4 & l0_victim_hot0_p4);
  wire l0_lost1_p4 = l0_wr0_p4 & (l0_hit0_p4 ? l0_lost_hit1_p4 : l0_lost_miss1_p4);
  wire l0_any1_p4 = (|l0_tag1_p4) & ~l0_lost1_p4;

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ENTRIES-1:0] l0_match1_p4 = l0_tag1_p4 & {ENTRIES{~l0_lost1_p4}};
  /* verilator lint_on UNUSEDSIGNAL */

  wire l0_hit1_p4 = l0_cmt_p4[1] & l0_any1_p4;
  wire [IDX_W-1:0] l0_idx1_p4 = l0_found_idx1_p4;

  wire [LE_W-1:0] l0_blk1_p4 = l0_blk_entry_p4[LE_W+:LE_W];
  wire [LE_W-1:0] l0_step1_p4 = l0_advance(l0_found1_p4, l0_train_p4[4+:4], l0_region1_p4);
  wire l0_eq1_p4 = |(l0_tag1_p4 & l0_next_eq1_p4);
  wire l0_moved1_p4 = (l0_step1_p4[LE_NEXT_LSB+:PC_W] != l0_found1_p4[LE_NEXT_LSB+:PC_W]);
  wire l0_same1_p4 = l0_eq1_p4 & l0_any1_p4;

  wire [LE_W-1:0] l0_new1_p4 = l0_same1_p4 ? l0_step1_p4 : l0_blk1_p4;
  wire l0_keep1_p4 = l0_same1_p4 & ~l0_moved1_p4;

  wire l0_wr1_p4 = l0_cmt_p4[1] & (l0_hit1_p4 | l0_cmt_taken_p4[1]);
  wire [LRU_W-1:0] l0_lru0_p4 = l0_wr0_p4 ? l0_touch_of(l0_lru_q, l0_wr_idx0_p4) : l0_lru_q;

  // After lane 0 touches an entry, the walk turns to the other half at the
  // root and finds that half untouched, so lane 0's index only picks one of
  // the walks taken from the flops.
  wire [IDX_W-1:0] l0_victim1_p4 = ~l0_wr0_p4 ? l0_victim0_p4
                                 : l0_wr_idx0_p4[IDX_W-1] ? {1'b0, l0_victim_lo_p4}
                                 : {1'b1, l0_victim_hi_p4};
  wire [IDX_W-1:0] l0_wr_idx1_p4 = l0_hit1_p4 ? l0_idx1_p4 : l0_victim1_p4;
  wire [LRU_W-1:0] l0_lru1_p4 = l0_wr1_p4 ? l0_touch_of(l0_lru0_p4, l0_wr_idx1_p4) : l0_lru0_p4;

  // ===========================================================================
  // Entry selects
  // ===========================================================================
  // The selects are built one-hot from the matches and the victim walks, so
  // that no index encoder and decoder sit in series behind the search. A hit
  // match is one-hot, which the checker asserts.
  wire [ENTRIES-1:0] l0_victim_hot1_p4 = ~l0_wr0_p4 ? l0_victim_hot0_p4
                                       : l0_wr_idx0_p4[IDX_W-1] ? {{HALF{1'b0}}, l0_hot_lo_p4}
                                       : {l0_hot_hi_p4, {HALF{1'b0}}};
  wire [ENTRIES-1:0] l0_pick0_p4 = l0_hit0_p4 ? l0_match0_p4 : l0_victim_hot0_p4;
  wire [ENTRIES-1:0] l0_pick1_p4 = l0_hit1_p4 ? l0_tag1_p4 : l0_victim_hot1_p4;
  wire [ENTRIES-1:0] l0_wr_hot0_p4 = {ENTRIES{l0_wr0_p4}} & l0_pick0_p4;
  wire [ENTRIES-1:0] l0_wr_hot1_p4 = {ENTRIES{l0_wr1_p4}} & l0_pick1_p4;

  // ===========================================================================
  // Record of the last committed block
  // ===========================================================================
  // Before a lane is applied, a valid record writes the lane's next PC as the
  // after-next PC of the recorded entry. The lane then leaves its own entry
  // in the record, or clears it when it neither hit nor wrote.
  wire l0_rec_valid_p4 = l0_rec_valid_q[l0_cmt_hart_q];
  wire [IDX_W-1:0] l0_rec_idx_p4 = l0_rec_idx_q[l0_cmt_hart_q*IDX_W+:IDX_W];

  wire l0_an_set0_p4 = l0_cmt_p4[0] & l0_rec_valid_p4;
  wire l0_rec_valid0_p4 = l0_cmt_valid_q[0] ? l0_wr0_p4 : l0_rec_valid_p4;
  wire [IDX_W-1:0] l0_rec_idx0_p4 = l0_wr0_p4 ? l0_wr_idx0_p4 : l0_rec_idx_p4;

  wire l0_an_set1_p4 = l0_cmt_p4[1] & l0_rec_valid0_p4;
  wire l0_rec_valid1_p4 = l0_cmt_valid_q[1] ? l0_wr1_p4 : l0_rec_valid0_p4;
  wire [IDX_W-1:0] l0_rec_idx1_p4 = l0_wr1_p4 ? l0_wr_idx1_p4 : l0_rec_idx0_p4;

  reg [ENTRIES-1:0] l0_rec_hot_p4;

  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      l0_rec_hot_p4[i] = (l0_rec_idx_p4 == i[IDX_W-1:0]);
    end
  end

  wire [ENTRIES-1:0] l0_rec_hot0_p4 = l0_wr0_p4 ? l0_wr_hot0_p4 : l0_rec_hot_p4;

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
    end else begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (l0_wr_hot0_p4[i] || l0_wr_hot1_p4[i]) begin
          l0_valid_q[i] <= 1'b1;
        end
      end
      l0_lru_q <= l0_lru1_p4;
    end
  end

  // ===========================================================================
  // After-next valid
  // ===========================================================================
  // A lane's after-next clear waits on its counter step, whose next PC runs
  // through the region increment and a 47-bit compare. The clears are
  // therefore registered as the written entries and the keep flags and
  // applied one cycle later. l0_an_live gives the P0 lookup and the next
  // update the bits with those clears applied. The sets of a cycle go into
  // l0_an_valid_q at once, and a lane 0 clear is masked where lane 1's
  // record write sets the entry again, so the result equals the four steps
  // in their order.
  reg [ENTRIES-1:0] l0_an_clr0_q;
  reg [ENTRIES-1:0] l0_an_clr1_q;
  reg l0_an_keep0_q;
  reg l0_an_keep1_q;

  wire [ENTRIES-1:0] l0_an_drop = (l0_an_clr1_q & {ENTRIES{~l0_an_keep1_q}})
                                | (l0_an_clr0_q & {ENTRIES{~l0_an_keep0_q}});
  assign l0_an_live = l0_an_valid_q & ~l0_an_drop;

  wire [ENTRIES-1:0] l0_an_hot_set0_p4 = l0_rec_hot_p4 & {ENTRIES{l0_an_set0_p4}};
  wire [ENTRIES-1:0] l0_an_hot_set1_p4 = l0_rec_hot0_p4 & {ENTRIES{l0_an_set1_p4}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l0_an_valid_q <= {ENTRIES{1'b0}};
      l0_an_clr0_q  <= {ENTRIES{1'b0}};
      l0_an_clr1_q  <= {ENTRIES{1'b0}};
      l0_an_keep0_q <= 1'b0;
      l0_an_keep1_q <= 1'b0;
    end else if (ctl_sweep) begin
      l0_an_valid_q <= {ENTRIES{1'b0}};
      l0_an_clr0_q  <= {ENTRIES{1'b0}};
      l0_an_clr1_q  <= {ENTRIES{1'b0}};
      l0_an_keep0_q <= 1'b0;
      l0_an_keep1_q <= 1'b0;
    end else begin
      l0_an_valid_q <= l0_an_live | l0_an_hot_set0_p4 | l0_an_hot_set1_p4;
      l0_an_clr0_q  <= l0_wr_hot0_p4 & ~l0_an_hot_set1_p4;
      l0_an_clr1_q  <= l0_wr_hot1_p4;
      l0_an_keep0_q <= l0_keep0_p4;
      l0_an_keep1_q <= l0_keep1_p4;
    end
  end

  // The hart and key part of the commit search is compared a cycle ahead,
  // for the hart on the commit bus, because the key compare at the fan-out of
  // the 32 entries missed the clock. An entry written in this cycle takes the
  // hart and key of the applied commit. A key changes only at the end of a
  // drain, when the block on the commit bus is blank, so no update searches
  // with the key it replaced.
  wire l0_cmt_ctx_new_p3 = (l0_cmt_hart_q == pipe_cmt_hart) & (l0_cmt_key_q == l0_cmt_key_p3);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l0_cmt_ctx_q <= {ENTRIES{1'b0}};
    end else if (ctl_sweep) begin
      l0_cmt_ctx_q <= {ENTRIES{1'b0}};
    end else begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (l0_wr_hot0_p4[i] || l0_wr_hot1_p4[i]) begin
          l0_cmt_ctx_q[i] <= l0_cmt_ctx_new_p3;
        end else begin
          l0_cmt_ctx_q[i] <= pipe_cmt_hart ? l0_ctx1[i] : l0_ctx0[i];
        end
      end
    end
  end

  // A redirect clears its hart's record after the commit applied in its cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l0_rec_valid_q <= {AKB_HARTS{1'b0}};
      l0_rec_idx_q   <= {AKB_HARTS * IDX_W{1'b0}};
    end else if (ctl_sweep) begin
      l0_rec_valid_q <= {AKB_HARTS{1'b0}};
    end else begin
      for (i = 0; i < AKB_HARTS; i = i + 1) begin
        if (ftq_rd_valid_rd[i]) begin
          l0_rec_valid_q[i] <= 1'b0;
        end else if (l0_cmt_valid_q[0] && (l0_cmt_hart_q == i[AKB_HART_W-1:0])) begin
          l0_rec_valid_q[i] <= l0_rec_valid1_p4;
        end
        if (l0_cmt_valid_q[0] && (l0_cmt_hart_q == i[AKB_HART_W-1:0])) begin
          l0_rec_idx_q[i*IDX_W+:IDX_W] <= l0_rec_idx1_p4;
        end
      end
    end
  end

  // Entries are flops with no reset. Only the valid bits guard them.
  always @(posedge clk) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (l0_wr_hot1_p4[i]) begin
        l0_entries_q[i*LE_W+:LE_W] <= l0_new1_p4;
      end else if (l0_wr_hot0_p4[i]) begin
        l0_entries_q[i*LE_W+:LE_W] <= l0_new0_p4;
      end
      if (l0_an_set1_p4 && l0_rec_hot0_p4[i]) begin
        l0_an_pcs_q[i*PC_W+:PC_W] <= l0_cmt_next_p4[PC_W+:PC_W];
      end else if (l0_an_set0_p4 && l0_rec_hot_p4[i]) begin
        l0_an_pcs_q[i*PC_W+:PC_W] <= l0_cmt_next_p4[0+:PC_W];
      end
    end
  end

endmodule
