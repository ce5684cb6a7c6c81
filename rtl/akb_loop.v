// =============================================================================
// akb_loop.v
// Four-way loop predictor with commit-time training
// =============================================================================

module akb_loop (
    input  wire         clk,
    input  wire         clk_tables,
    input  wire         rst_n,
    input  wire [  1:0] ctl_level,
    input  wire [ 31:0] ctl_key0,
    input  wire [ 31:0] ctl_key1,
    input  wire         ctl_sweep,
    input  wire [  1:0] pipe_valid_p1,
    input  wire         pipe_hart_p1,
    input  wire [ 93:0] pipe_pc_p1,
    input  wire         pipe_blank_p1,
    input  wire [  1:0] btb_s0_valid_p1,
    input  wire [  7:0] btb_s0_off_p1,
    input  wire [  5:0] btb_s1_type_p1,
    input  wire [  7:0] btb_s1_off_p1,
    input  wire [ 39:0] hist_loop_cnt_p3,
    input  wire         trn_loop_valid,
    // The training chain reads its own copy of the oldest job, which the
    // bound checker compares with these
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire         trn_loop_hart,
    input  wire [  3:0] trn_loop_slot_valid,
    input  wire [187:0] trn_loop_pc,
    input  wire [  3:0] trn_loop_taken,
    input  wire [  3:0] trn_loop_hit,
    input  wire [ 23:0] trn_loop_id,
    input  wire [255:0] trn_loop_hot,
    input  wire [ 39:0] trn_loop_cnt,
    input  wire [  3:0] trn_loop_alloc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [182:0] trn_loop_next,
    output wire [  3:0] loop_hit_p3,
    output wire [ 23:0] loop_id_p3,
    output wire [  3:0] loop_dir_p3,
    output wire [  3:0] loop_use_p3,
    output wire [  3:0] loop_pred_p3
);

  // Shared definitions, not all of which are used here
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "akb_defs.vh"
  `include "akb_hash.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOTS = AKB_LANES * AKB_SLOTS;
  localparam integer ENTRIES = AKB_LOOP_ENTRIES;
  localparam integer ID_W = AKB_LOOP_ID_W;
  localparam integer SET_W = AKB_LOOP_SET_W;
  localparam integer WAYS = AKB_LOOP_WAYS;
  localparam integer WAY_W = ID_W - SET_W;
  localparam integer TAG_W = AKB_LOOP_TAG_W;
  localparam integer CNT_W = AKB_LOOP_CNT_W;
  localparam integer CONF_W = AKB_LOOP_CONF_W;
  localparam integer PC_W = AKB_PC_W;
  localparam [CONF_W-1:0] CONF_MAX = {CONF_W{1'b1}};

  // Trip sources of a training view, one-hot
  localparam integer SRC_W = SLOTS + 2;
  localparam integer SRC_BASE = 0;
  localparam integer SRC_ZERO = 1;
  localparam integer SRC_CNT = 2;
  localparam [SRC_W-1:0] ONE_BASE = 1 << SRC_BASE;
  localparam [SRC_W-1:0] ONE_ZERO = 1 << SRC_ZERO;

  genvar slot;
  genvar way;
  genvar prior;
  genvar source;
  genvar entry;

  // ===========================================================================
  // Table
  // ===========================================================================

  wire [       ENTRIES-1:0] loop_valid;
  wire [ ENTRIES*TAG_W-1:0] loop_tag;
  wire [       ENTRIES-1:0] loop_dir;
  wire [ ENTRIES*CNT_W-1:0] loop_trip;
  wire [ENTRIES*CONF_W-1:0] loop_conf;

  // ===========================================================================
  // P1 set and tag of the usable conditional slots, A0, A1, B0, B1
  // ===========================================================================

  wire [     AKB_KEY_W-1:0] loop_key_p1 = pipe_hart_p1 ? ctl_key1 : ctl_key0;
  wire                      loop_level = (ctl_level == AKB_LVL_LOOP);
  wire [         SLOTS-1:0] loop_look_p1;
  wire [   SLOTS*SET_W-1:0] loop_set_p1;
  wire [   SLOTS*TAG_W-1:0] loop_tag_p1;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot_p1
      localparam integer LANE = slot / AKB_SLOTS;
      localparam [0:0] FIRST = (slot % AKB_SLOTS) == 0;

      wire [AKB_OFF_W-1:0] start = pipe_pc_p1[LANE*PC_W+:AKB_OFF_W];
      wire [AKB_OFF_W-1:0] off = FIRST ? btb_s0_off_p1[LANE*AKB_OFF_W+:AKB_OFF_W]
                                       : btb_s1_off_p1[LANE*AKB_OFF_W+:AKB_OFF_W];
      wire cond = FIRST ? btb_s0_valid_p1[LANE] : (btb_s1_type_p1[LANE*3+:3] == AKB_BR_COND);
      wire [PC_W-1:0] slot_pc = {pipe_pc_p1[LANE*PC_W+AKB_OFF_W+:PC_W-AKB_OFF_W], off};

      assign loop_look_p1[slot] = pipe_valid_p1[LANE] & ~pipe_blank_p1 & loop_level & cond
                                & (off >= start);
      assign loop_set_p1[slot*SET_W+:SET_W] = akb_loop_set(slot_pc, loop_key_p1, pipe_hart_p1);
      assign loop_tag_p1[slot*TAG_W+:TAG_W] = akb_loop_tag(slot_pc, loop_key_p1, pipe_hart_p1);
    end
  endgenerate

  reg [      SLOTS-1:0] loop_look_p2;
  reg [SLOTS*SET_W-1:0] loop_set_p2;
  reg [SLOTS*TAG_W-1:0] loop_tag_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_look_p2 <= {SLOTS{1'b0}};
    end else begin
      loop_look_p2 <= loop_look_p1;
    end
  end

  always @(posedge clk) begin
    if (|loop_look_p1) begin
      loop_set_p2 <= loop_set_p1;
      loop_tag_p2 <= loop_tag_p1;
    end
  end

  // ===========================================================================
  // P2 tag compare
  // ===========================================================================
  // The compare reads the table flops, so a P1 pair sees the training write
  // of its own P1 cycle and nothing later.

  wire [      SLOTS-1:0] loop_match_p2;
  wire [ SLOTS*ID_W-1:0] loop_entry_p2;
  wire [      SLOTS-1:0] loop_dir_sel_p2;
  wire [SLOTS*CNT_W-1:0] loop_trip_sel_p2;
  wire [      SLOTS-1:0] loop_sure_sel_p2;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_look
      wire    [     SET_W-1:0] loop_set = loop_set_p2[slot*SET_W+:SET_W];
      wire    [      WAYS-1:0] loop_match;
      wire    [      WAYS-1:0] loop_way_dir;
      wire    [WAYS*CNT_W-1:0] loop_way_trip;
      wire    [      WAYS-1:0] loop_way_sure;
      reg     [     WAY_W-1:0] loop_way;
      reg                      loop_dir_sel;
      reg     [     CNT_W-1:0] loop_trip_sel;
      reg                      loop_sure_sel;
      integer                  index;

      // Ways of the set, read beside the tag compare
      for (way = 0; way < WAYS; way = way + 1) begin : g_way
        localparam [WAY_W-1:0] WAY_ID = way;
        wire [ID_W-1:0] loop_entry = {loop_set, WAY_ID};

        assign loop_match[way] = loop_valid[loop_entry] &
                                 (loop_tag[loop_entry*TAG_W+:TAG_W] ==
                                  loop_tag_p2[slot*TAG_W+:TAG_W]);
        assign loop_way_dir[way] = loop_dir[loop_entry];
        assign loop_way_trip[way*CNT_W+:CNT_W] = loop_trip[loop_entry*CNT_W+:CNT_W];
        assign loop_way_sure[way] = (loop_conf[loop_entry*CONF_W+:CONF_W] == CONF_MAX) &
                                    (|loop_trip[loop_entry*CNT_W+:CNT_W]);
      end

      // Lowest matching way, fields of a miss are zero
      always @(*) begin
        loop_way      = {WAY_W{1'b0}};
        loop_dir_sel  = 1'b0;
        loop_trip_sel = {CNT_W{1'b0}};
        loop_sure_sel = 1'b0;
        for (index = WAYS - 1; index >= 0; index = index - 1) begin
          if (loop_match[index]) begin
            loop_way      = index[WAY_W-1:0];
            loop_dir_sel  = loop_way_dir[index];
            loop_trip_sel = loop_way_trip[index*CNT_W+:CNT_W];
            loop_sure_sel = loop_way_sure[index];
          end
        end
      end

      assign loop_match_p2[slot] = loop_look_p2[slot] & (|loop_match);
      assign loop_entry_p2[slot*ID_W+:ID_W] = {loop_set, loop_way};
      assign loop_dir_sel_p2[slot] = loop_dir_sel;
      assign loop_trip_sel_p2[slot*CNT_W+:CNT_W] = loop_trip_sel;
      assign loop_sure_sel_p2[slot] = loop_sure_sel;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Hits of B on an entry that A hit are dropped
  // ---------------------------------------------------------------------------
  wire [      SLOTS-1:0] loop_hit_p2;
  wire [ SLOTS*ID_W-1:0] loop_id_p2;
  wire [      SLOTS-1:0] loop_dir_p2;
  wire [SLOTS*CNT_W-1:0] loop_trip_p2;
  wire [      SLOTS-1:0] loop_sure_p2;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_keep
      wire [ID_W-1:0] id = loop_entry_p2[slot*ID_W+:ID_W];
      wire shared;

      if (slot < AKB_SLOTS) begin : g_lane_a
        assign shared = 1'b0;
      end else begin : g_lane_b
        assign shared = (loop_match_p2[0] & (loop_entry_p2[0+:ID_W] == id))
                      | (loop_match_p2[1] & (loop_entry_p2[ID_W+:ID_W] == id));
      end

      wire hit = loop_match_p2[slot] & ~shared;

      assign loop_hit_p2[slot] = hit;
      assign loop_id_p2[slot*ID_W+:ID_W] = {ID_W{hit}} & id;
      assign loop_dir_p2[slot] = hit & loop_dir_sel_p2[slot];
      assign loop_trip_p2[slot*CNT_W+:CNT_W] = {CNT_W{hit}} & loop_trip_sel_p2[slot*CNT_W+:CNT_W];
      assign loop_sure_p2[slot] = hit & loop_sure_sel_p2[slot];
    end
  endgenerate

  reg [      SLOTS-1:0] loop_hit_p3_q;
  reg [ SLOTS*ID_W-1:0] loop_id_p3_q;
  reg [      SLOTS-1:0] loop_dir_p3_q;
  reg [SLOTS*CNT_W-1:0] loop_trip_p3;
  reg [      SLOTS-1:0] loop_sure_p3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_hit_p3_q <= {SLOTS{1'b0}};
    end else begin
      loop_hit_p3_q <= loop_hit_p2;
    end
  end

  always @(posedge clk) begin
    loop_id_p3_q  <= loop_id_p2;
    loop_dir_p3_q <= loop_dir_p2;
    loop_trip_p3  <= loop_trip_p2;
    loop_sure_p3  <= loop_sure_p2;
  end

  // ===========================================================================
  // P3 prediction
  // ===========================================================================

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_pred
      wire loop_exit = (hist_loop_cnt_p3[slot*CNT_W+:CNT_W] == loop_trip_p3[slot*CNT_W+:CNT_W]);

      assign loop_pred_p3[slot] = loop_hit_p3_q[slot] & (loop_dir_p3_q[slot] ^ loop_exit);
      assign loop_use_p3[slot]  = loop_hit_p3_q[slot] & loop_sure_p3[slot] & loop_level;
    end
  endgenerate

  assign loop_hit_p3 = loop_hit_p3_q;
  assign loop_id_p3  = loop_id_p3_q;
  assign loop_dir_p3 = loop_dir_p3_q;

  // ===========================================================================
  // Training, slot by slot on the table left by the slots before
  // ===========================================================================
  // Each slot sees its recorded entry and the ways of its allocation set as
  // the earlier slots of the job left them. The unit keeps its own copy of
  // the oldest job's loop fields, loaded from trn_loop_next as akb_train
  // loads its register, and beside it everything that depends on the job
  // alone: the key-free parts of the set and tag hashes and the compares
  // between slots. The chain of slots then starts from registers, and the
  // commit gates only the table write at its end. The hashes take the key of
  // the cycle before, which a commit always shares: a key changes only at the
  // end of a drain, after a cycle in which no job was held or built.

  localparam integer SETS = ENTRIES / WAYS;
  localparam integer TO_LANE_W = 91;
  localparam integer TO_PC_LSB = 0;
  localparam integer TO_OFF_LSB = 43;
  localparam integer TO_TAKEN_LSB = 51;
  localparam integer TO_WRONG_LSB = 53;
  localparam integer TO_SV_LSB = 55;
  localparam integer TO_HIT_LSB = 57;
  localparam integer TO_ID_LSB = 59;
  localparam integer TO_CNT_LSB = 71;
  localparam integer TO_HART_BIT = 2 * TO_LANE_W;

  // ---------------------------------------------------------------------------
  // Job fields of the next cycle
  // ---------------------------------------------------------------------------
  wire                   loop_hart_nx = trn_loop_next[TO_HART_BIT];
  wire [  AKB_KEY_W-1:0] loop_key_nx = loop_hart_nx ? ctl_key1 : ctl_key0;
  wire [      SLOTS-1:0] loop_sv_nx;
  wire [      SLOTS-1:0] loop_taken_nx;
  wire [      SLOTS-1:0] loop_hit_nx;
  wire [      SLOTS-1:0] loop_alloc_nx;
  wire [ SLOTS*ID_W-1:0] loop_id_nx;
  wire [SLOTS*CNT_W-1:0] loop_cnt_nx;
  wire [SLOTS*SET_W-1:0] loop_pset_nx;
  wire [SLOTS*TAG_W-1:0] loop_ptag_nx;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_next_job
      localparam integer LANE = slot / AKB_SLOTS;
      localparam integer PART = slot % AKB_SLOTS;
      localparam integer BASE = LANE * TO_LANE_W;

      wire [PC_W-1:0] pc = {
        trn_loop_next[BASE+TO_PC_LSB+:PC_W-AKB_OFF_W],
        trn_loop_next[BASE+TO_OFF_LSB+PART*AKB_OFF_W+:AKB_OFF_W]
      };

      assign loop_sv_nx[slot] = trn_loop_next[BASE+TO_SV_LSB+PART];
      assign loop_taken_nx[slot] = trn_loop_next[BASE+TO_TAKEN_LSB+PART];
      assign loop_hit_nx[slot] = trn_loop_next[BASE+TO_HIT_LSB+PART];
      assign loop_alloc_nx[slot] = trn_loop_next[BASE+TO_WRONG_LSB+PART];
      assign loop_id_nx[slot*ID_W+:ID_W] = trn_loop_next[BASE+TO_ID_LSB+PART*ID_W+:ID_W];
      assign loop_cnt_nx[slot*CNT_W+:CNT_W] = trn_loop_next[BASE+TO_CNT_LSB+PART*CNT_W+:CNT_W];
      assign loop_pset_nx[slot*SET_W+:SET_W] = akb_loop_set(pc, loop_key_nx, loop_hart_nx);
      assign loop_ptag_nx[slot*TAG_W+:TAG_W] = akb_loop_tag(pc, loop_key_nx, loop_hart_nx);
    end
  endgenerate

  // Pair compares, earlier slot j and later slot k at bit j * SLOTS + k
  reg     [SLOTS*SLOTS-1:0] loop_same_id_nx;
  reg     [SLOTS*SLOTS-1:0] loop_same_tag_nx;
  reg     [SLOTS*SLOTS-1:0] loop_same_pset_nx;
  reg     [SLOTS*SLOTS-1:0] loop_same_set_nx;
  reg     [SLOTS*SLOTS-1:0] loop_cnt_eq_nx;
  reg     [SLOTS*SLOTS-1:0] loop_cnt_ge_nx;
  reg     [      SLOTS-1:0] loop_cnt_zero_nx;
  reg     [SLOTS*SLOTS-1:0] loop_in_set_nx;
  integer                   early;
  integer                   late;

  always @(*) begin
    loop_same_id_nx   = {SLOTS * SLOTS{1'b0}};
    loop_same_tag_nx  = {SLOTS * SLOTS{1'b0}};
    loop_same_pset_nx = {SLOTS * SLOTS{1'b0}};
    loop_same_set_nx  = {SLOTS * SLOTS{1'b0}};
    loop_cnt_eq_nx    = {SLOTS * SLOTS{1'b0}};
    loop_cnt_ge_nx    = {SLOTS * SLOTS{1'b0}};
    loop_in_set_nx    = {SLOTS * SLOTS{1'b0}};
    for (late = 0; late < SLOTS; late = late + 1) begin
      loop_cnt_zero_nx[late] = (loop_cnt_nx[late*CNT_W+:CNT_W] == {CNT_W{1'b0}});
      for (early = 0; early < late; early = early + 1) begin
        loop_same_id_nx[early*SLOTS+late] =
            (loop_id_nx[early*ID_W+:ID_W] == loop_id_nx[late*ID_W+:ID_W]);
        loop_same_tag_nx[early*SLOTS+late] =
            (loop_ptag_nx[early*TAG_W+:TAG_W] == loop_ptag_nx[late*TAG_W+:TAG_W]);
        loop_same_pset_nx[early*SLOTS+late] =
            (loop_pset_nx[early*SET_W+:SET_W] == loop_pset_nx[late*SET_W+:SET_W]);
        loop_cnt_eq_nx[early*SLOTS+late] =
            (loop_cnt_nx[late*CNT_W+:CNT_W] == loop_cnt_nx[early*CNT_W+:CNT_W]);
        loop_cnt_ge_nx[early*SLOTS+late] =
            (loop_cnt_nx[late*CNT_W+:CNT_W] >= loop_cnt_nx[early*CNT_W+:CNT_W]);
        // Set of the earlier slot against the later slot's recorded id, and
        // the earlier slot's recorded id against the later slot's set
        loop_same_set_nx[early*SLOTS+late] =
            (loop_pset_nx[early*SET_W+:SET_W] == loop_id_nx[late*ID_W+WAY_W+:SET_W]);
        loop_in_set_nx[early*SLOTS+late] =
            (loop_id_nx[early*ID_W+WAY_W+:SET_W] == loop_pset_nx[late*SET_W+:SET_W]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job registers
  // ---------------------------------------------------------------------------
  // No reset, like the register in akb_train, because nothing is written
  // without a commit
  reg     [        SLOTS-1:0] loop_sv_tr;
  reg     [        SLOTS-1:0] loop_taken_tr;
  reg     [        SLOTS-1:0] loop_hit_tr;
  reg     [        SLOTS-1:0] loop_alloc_tr;
  reg     [   SLOTS*ID_W-1:0] loop_id_tr;
  reg     [  SLOTS*CNT_W-1:0] loop_cnt_tr;
  reg     [  SLOTS*SET_W-1:0] loop_pset_tr;
  reg     [  SLOTS*TAG_W-1:0] loop_ptag_tr;
  reg     [SLOTS*ENTRIES-1:0] loop_hot_tr;
  reg     [  SLOTS*SLOTS-1:0] loop_same_id_tr;
  reg     [  SLOTS*SLOTS-1:0] loop_same_tag_tr;
  reg     [  SLOTS*SLOTS-1:0] loop_same_pset_tr;
  reg     [  SLOTS*SLOTS-1:0] loop_same_set_tr;
  reg     [  SLOTS*SLOTS-1:0] loop_in_set_tr;
  reg     [   SLOTS*SETS-1:0] loop_set_hot_tr;
  reg     [  SLOTS*SLOTS-1:0] loop_cnt_eq_tr;
  reg     [  SLOTS*SLOTS-1:0] loop_cnt_ge_tr;
  reg     [        SLOTS-1:0] loop_cnt_zero_tr;
  integer                     hot_slot;

  always @(posedge clk) begin
    loop_sv_tr        <= loop_sv_nx;
    loop_taken_tr     <= loop_taken_nx;
    loop_hit_tr       <= loop_hit_nx;
    loop_alloc_tr     <= loop_alloc_nx;
    loop_id_tr        <= loop_id_nx;
    loop_cnt_tr       <= loop_cnt_nx;
    loop_pset_tr      <= loop_pset_nx;
    loop_ptag_tr      <= loop_ptag_nx;
    loop_same_id_tr   <= loop_same_id_nx;
    loop_same_tag_tr  <= loop_same_tag_nx;
    loop_same_pset_tr <= loop_same_pset_nx;
    loop_same_set_tr  <= loop_same_set_nx;
    loop_in_set_tr    <= loop_in_set_nx;
    loop_cnt_eq_tr    <= loop_cnt_eq_nx;
    loop_cnt_ge_tr    <= loop_cnt_ge_nx;
    loop_cnt_zero_tr  <= loop_cnt_zero_nx;
    for (hot_slot = 0; hot_slot < SLOTS; hot_slot = hot_slot + 1) begin
      loop_hot_tr[hot_slot*ENTRIES+:ENTRIES] <= {{(ENTRIES - 1) {1'b0}}, 1'b1}
          << loop_id_nx[hot_slot*ID_W+:ID_W];
      loop_set_hot_tr[hot_slot*SETS+:SETS] <= {{(SETS - 1) {1'b0}}, 1'b1}
          << loop_pset_nx[hot_slot*SET_W+:SET_W];
    end
  end

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_train
      wire [TAG_W-1:0] tag = loop_ptag_tr[slot*TAG_W+:TAG_W];
      wire [SET_W-1:0] set = loop_pset_tr[slot*SET_W+:SET_W];
      wire [SETS-1:0] set_hot = loop_set_hot_tr[slot*SETS+:SETS];
      wire [ID_W-1:0] id = loop_id_tr[slot*ID_W+:ID_W];
      wire [ENTRIES-1:0] hot = loop_hot_tr[slot*ENTRIES+:ENTRIES];
      wire [CNT_W-1:0] cnt = loop_cnt_tr[slot*CNT_W+:CNT_W];
      wire on = loop_sv_tr[slot];

      // Table as it stands, read through the one-hot copy of the id
      reg base_valid;
      reg [TAG_W-1:0] base_tag;
      reg base_dir;
      reg [CNT_W-1:0] base_trip;
      reg [CONF_W-1:0] base_conf;
      integer index;

      always @(*) begin
        base_valid = 1'b0;
        base_tag   = {TAG_W{1'b0}};
        base_dir   = 1'b0;
        base_trip  = {CNT_W{1'b0}};
        base_conf  = {CONF_W{1'b0}};
        for (index = 0; index < ENTRIES; index = index + 1) begin
          base_valid = base_valid | (hot[index] & loop_valid[index]);
          base_tag   = base_tag | ({TAG_W{hot[index]}} & loop_tag[index*TAG_W+:TAG_W]);
          base_dir   = base_dir | (hot[index] & loop_dir[index]);
          base_trip  = base_trip | ({CNT_W{hot[index]}} & loop_trip[index*CNT_W+:CNT_W]);
          base_conf  = base_conf | ({CONF_W{hot[index]}} & loop_conf[index*CONF_W+:CONF_W]);
        end
      end

      wire base_same = (base_tag == tag);
      wire [WAYS-1:0] base_free;
      wire [WAYS-1:0] base_weak;

      // The trip a slot sees is the stored one, zero after an allocation, or
      // the count of an earlier slot that moved it. The count is compared
      // with every one of them here, and the view carries only which one it
      // holds, to keep the trip compares off the chain of slots.
      wire [SRC_W-1:0] src_eq;
      wire [SRC_W-1:0] src_ge;

      // Stored trip of the recorded entry
      assign src_eq[SRC_BASE] = (cnt == base_trip);
      assign src_ge[SRC_BASE] = (cnt >= base_trip);
      assign src_eq[SRC_ZERO] = loop_cnt_zero_tr[slot];
      assign src_ge[SRC_ZERO] = 1'b1;

      for (source = 0; source < SLOTS; source = source + 1) begin : g_source
        if (source < slot) begin : g_earlier
          assign src_eq[SRC_CNT+source] = loop_cnt_eq_tr[source*SLOTS+slot];
          assign src_ge[SRC_CNT+source] = loop_cnt_ge_tr[source*SLOTS+slot];
        end else begin : g_later
          assign src_eq[SRC_CNT+source] = 1'b0;
          assign src_ge[SRC_CNT+source] = 1'b0;
        end
      end

      // Ways of the allocation set, read through the one-hot copy of the set
      for (way = 0; way < WAYS; way = way + 1) begin : g_way
        wire [SETS-1:0] valid_ways;
        wire [SETS-1:0] weak_ways;

        for (entry = 0; entry < SETS; entry = entry + 1) begin : g_set
          assign valid_ways[entry] = loop_valid[entry*WAYS+way];
          assign weak_ways[entry]  = (loop_conf[(entry*WAYS+way)*CONF_W+:CONF_W] == {CONF_W{1'b0}});
        end

        assign base_free[way] = ~|(set_hot & valid_ways);
        assign base_weak[way] = |(set_hot & weak_ways);
      end

      // Writes of the earlier slots, oldest first. A way that an earlier
      // slot allocated is neither free nor weak for a later allocation.
      for (prior = 0; prior < slot; prior = prior + 1) begin : g_prior
        wire prior_new = g_train[prior].fresh;
        wire prior_hit = g_train[prior].we & ~prior_new;
        wire [WAY_W-1:0] prior_way = g_train[prior].wway;
        wire same_id = loop_same_id_tr[prior*SLOTS+slot];
        wire same_set = loop_same_set_tr[prior*SLOTS+slot];
        wire own_set = loop_same_pset_tr[prior*SLOTS+slot];
        wire same_entry = (prior_hit & same_id)
            | (prior_new & same_set & (prior_way == id[WAY_W-1:0]));

        wire in_valid;
        wire in_same;
        wire in_dir;
        wire [CNT_W-1:0] in_trip;
        wire [SRC_W-1:0] in_src;
        wire [CONF_W-1:0] in_conf;
        wire [WAYS-1:0] in_free;
        wire [WAYS-1:0] in_weak;
        wire [WAYS-1:0] in_taken;

        if (prior == 0) begin : g_first
          assign in_valid = base_valid;
          assign in_same  = base_same;
          assign in_dir   = base_dir;
          assign in_trip  = base_trip;
          assign in_src   = ONE_BASE;
          assign in_conf  = base_conf;
          assign in_free  = base_free;
          assign in_weak  = base_weak;
          assign in_taken = {WAYS{1'b0}};
        end else begin : g_next
          assign in_valid = g_prior[prior-1].out_valid;
          assign in_same  = g_prior[prior-1].out_same;
          assign in_dir   = g_prior[prior-1].out_dir;
          assign in_trip  = g_prior[prior-1].out_trip;
          assign in_src   = g_prior[prior-1].out_src;
          assign in_conf  = g_prior[prior-1].out_conf;
          assign in_free  = g_prior[prior-1].out_free;
          assign in_weak  = g_prior[prior-1].out_weak;
          assign in_taken = g_prior[prior-1].out_taken;
        end

        wire out_valid = same_entry | in_valid;
        wire out_same = same_entry ? loop_same_tag_tr[prior*SLOTS+slot] : in_same;
        wire out_dir = same_entry ? g_train[prior].wdir : in_dir;
        wire [CNT_W-1:0] out_trip = same_entry ? g_train[prior].wtrip : in_trip;
        wire [SRC_W-1:0] out_src = same_entry ? g_train[prior].wsrc : in_src;
        wire [CONF_W-1:0] out_conf = same_entry ? g_train[prior].wconf : in_conf;
        wire [WAYS-1:0] out_free;
        wire [WAYS-1:0] out_weak;
        wire [WAYS-1:0] out_taken;

        for (way = 0; way < WAYS; way = way + 1) begin : g_prior_way
          localparam [WAY_W-1:0] WAY_ID = way;
          wire here = (prior_hit & loop_in_set_tr[prior*SLOTS+slot] & (g_train[prior].id[WAY_W-1:0] == WAY_ID))
              | (prior_new & own_set & (prior_way == WAY_ID));
          assign out_taken[way] = in_taken[way] | (here & prior_new);
          assign out_free[way]  = in_free[way] & ~here;
          assign out_weak[way]  = here ? (g_train[prior].wconf == {CONF_W{1'b0}}) : in_weak[way];
        end
      end

      wire view_valid;
      wire view_same;
      wire view_dir;
      wire [CNT_W-1:0] view_trip;
      wire [SRC_W-1:0] view_src;
      wire [CONF_W-1:0] view_conf;
      wire [WAYS-1:0] view_free;
      wire [WAYS-1:0] view_weak;

      if (slot == 0) begin : g_view_base
        assign view_valid = base_valid;
        assign view_same  = base_same;
        assign view_dir   = base_dir;
        assign view_trip  = base_trip;
        assign view_src   = ONE_BASE;
        assign view_conf  = base_conf;
        assign view_free  = base_free;
        assign view_weak  = base_weak;
      end else begin : g_view_prior
        wire [WAYS-1:0] taken = g_prior[slot-1].out_taken;
        assign view_valid = g_prior[slot-1].out_valid;
        assign view_same  = g_prior[slot-1].out_same;
        assign view_dir   = g_prior[slot-1].out_dir;
        assign view_trip  = g_prior[slot-1].out_trip;
        assign view_src   = g_prior[slot-1].out_src;
        assign view_conf  = g_prior[slot-1].out_conf;
        assign view_free  = g_prior[slot-1].out_free & ~taken;
        assign view_weak  = g_prior[slot-1].out_weak & ~taken;
      end

      // Rule of this slot
      wire we;
      wire fresh;
      wire [ID_W-1:0] wid;
      wire [WAY_W-1:0] wway;
      wire wdir;
      wire [CNT_W-1:0] wtrip;
      wire [CONF_W-1:0] wconf;

      wire at_trip = |(view_src & src_eq);
      wire reached_trip = |(view_src & src_ge);
      wire moved = (loop_taken_tr[slot] != view_dir) & ~at_trip;
      // No slot reads the source of the last one
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SRC_W-1:0] wsrc = (~we | fresh) ? ONE_ZERO
                            : moved ? ({{(SRC_W - 1) {1'b0}}, 1'b1} << (SRC_CNT + slot)) : view_src;
      /* verilator lint_on UNUSEDSIGNAL */

      akb_loop_rule u_rule (
          .loop_on         (on),
          .loop_hit        (loop_hit_tr[slot]),
          .loop_alloc      (loop_alloc_tr[slot]),
          .loop_taken      (loop_taken_tr[slot]),
          .loop_cnt        (cnt),
          .loop_set        (set),
          .loop_id         (id),
          .loop_entry_valid(view_valid),
          .loop_entry_same (view_same),
          .loop_entry_dir  (view_dir),
          .loop_entry_trip (view_trip),
          .loop_at_trip    (at_trip),
          .loop_reached    (reached_trip),
          .loop_entry_conf (view_conf),
          .loop_way_free   (view_free),
          .loop_way_weak   (view_weak),
          .loop_we         (we),
          .loop_new        (fresh),
          .loop_wid        (wid),
          .loop_way        (wway),
          .loop_wdir       (wdir),
          .loop_wtrip      (wtrip),
          .loop_wconf      (wconf)
      );
    end
  endgenerate

  // Slot outcomes for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     SLOTS-1:0] loop_we_tr;
  wire [     SLOTS-1:0] loop_new_tr;
  wire [SLOTS*ID_W-1:0] loop_wid_tr;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_outcome
      assign loop_we_tr[slot] = trn_loop_valid & g_train[slot].we;
      assign loop_new_tr[slot] = trn_loop_valid & g_train[slot].fresh;
      assign loop_wid_tr[slot*ID_W+:ID_W] = g_train[slot].wid;
    end
  endgenerate

  // ===========================================================================
  // Table update
  // ===========================================================================
  // The last slot of the job that writes an entry wins, because each slot
  // was worked out on the result of the slots before it. Reset and the whole
  // sweep clear every field, which leaves the same table as a clear at the
  // start because no job runs during a sweep.

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      localparam [ID_W-1:0] ENTRY_ID = entry;

      // A hit writes its recorded id and an allocation its set and way, so
      // the late way meets only a two-bit compare here.
      wire [SLOTS-1:0] sel;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_sel
        wire hit_write = g_train[slot].we & ~g_train[slot].fresh;
        assign sel[slot] = (hit_write & g_train[slot].hot[entry])
            | (g_train[slot].fresh & g_train[slot].set_hot[entry/WAYS]
               & (g_train[slot].wway == ENTRY_ID[WAY_W-1:0]));
      end

      wire [       1:0] last = sel[3] ? 2'd3 : sel[2] ? 2'd2 : sel[1] ? 2'd1 : 2'd0;

      reg               loop_valid_q;
      reg  [ TAG_W-1:0] loop_tag_q;
      reg               loop_dir_q;
      reg  [ CNT_W-1:0] loop_trip_q;
      reg  [CONF_W-1:0] loop_conf_q;

      always @(posedge clk_tables or negedge rst_n) begin
        if (!rst_n) begin
          loop_valid_q <= 1'b0;
          loop_tag_q   <= {TAG_W{1'b0}};
          loop_dir_q   <= 1'b0;
          loop_trip_q  <= {CNT_W{1'b0}};
          loop_conf_q  <= {CONF_W{1'b0}};
        end else if (ctl_sweep) begin
          loop_valid_q <= 1'b0;
          loop_tag_q   <= {TAG_W{1'b0}};
          loop_dir_q   <= 1'b0;
          loop_trip_q  <= {CNT_W{1'b0}};
          loop_conf_q  <= {CONF_W{1'b0}};
        end else if (trn_loop_valid && (|sel)) begin
          loop_valid_q <= 1'b1;
          case (last)
            2'd3: begin
              loop_tag_q  <= g_train[3].tag;
              loop_dir_q  <= g_train[3].wdir;
              loop_trip_q <= g_train[3].wtrip;
              loop_conf_q <= g_train[3].wconf;
            end
            2'd2: begin
              loop_tag_q  <= g_train[2].tag;
              loop_dir_q  <= g_train[2].wdir;
              loop_trip_q <= g_train[2].wtrip;
              loop_conf_q <= g_train[2].wconf;
            end
            2'd1: begin
              loop_tag_q  <= g_train[1].tag;
              loop_dir_q  <= g_train[1].wdir;
              loop_trip_q <= g_train[1].wtrip;
              loop_conf_q <= g_train[1].wconf;
            end
            default: begin
              loop_tag_q  <= g_train[0].tag;
              loop_dir_q  <= g_train[0].wdir;
              loop_trip_q <= g_train[0].wtrip;
              loop_conf_q <= g_train[0].wconf;
            end
          endcase
        end
      end

      assign loop_valid[entry]               = loop_valid_q;
      assign loop_tag[entry*TAG_W+:TAG_W]    = loop_tag_q;
      assign loop_dir[entry]                 = loop_dir_q;
      assign loop_trip[entry*CNT_W+:CNT_W]   = loop_trip_q;
      assign loop_conf[entry*CONF_W+:CONF_W] = loop_conf_q;
    end
  endgenerate

endmodule
