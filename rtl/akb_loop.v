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
    input  wire [ 39:0] hist_loop_cnt_p2,
    // Lane 1 of the entry is zero unless it commits, so its valid is not
    // read, and of the entry only the blank bits and slot loop fields are
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  1:0] pipe_cmt_valid,
    input  wire         pipe_cmt_hart,
    input  wire [683:0] pipe_cmt_entry,
    /* verilator lint_on UNUSEDSIGNAL */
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
    output wire [ 23:0] loop_id_p2,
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
  localparam integer CE_W = AKB_CE_W;
  localparam [CONF_W-1:0] CONF_MAX = {CONF_W{1'b1}};
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};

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
  // A job's writes reach the table flops one cycle after its commit, from the
  // pending write register, to keep the last-writer decode of every entry off
  // the training chain. Each reader of that cycle (the P2 compare and the
  // next job's chain) lays the pending write over the entries it reads, so
  // the table looks written at the commit. Which entries of the next readers
  // the write holds is registered with it, so the overlay starts from
  // registers beside the flop read.

  wire [         ENTRIES-1:0] loop_valid;
  wire [   ENTRIES*TAG_W-1:0] loop_tag;
  wire [         ENTRIES-1:0] loop_dir;
  wire [   ENTRIES*CNT_W-1:0] loop_trip;
  wire [  ENTRIES*CONF_W-1:0] loop_conf;

  // Pending write of the last commit, one record per slot. A slot keeps its
  // recorded id, its allocation set and way, and the source of its trip
  // (Training), from which the written id and trip are formed.
  reg  [           SLOTS-1:0] loop_pend_we_tr;
  reg  [           SLOTS-1:0] loop_pend_new_tr;
  reg  [      SLOTS*ID_W-1:0] loop_pend_rec_tr;
  reg  [     SLOTS*SET_W-1:0] loop_pend_set_tr;
  reg  [     SLOTS*WAY_W-1:0] loop_pend_wway_tr;
  reg  [     SLOTS*TAG_W-1:0] loop_pend_tag_tr;
  reg  [           SLOTS-1:0] loop_pend_dir_tr;
  reg  [     SLOTS*SRC_W-1:0] loop_pend_src_tr;
  reg  [     SLOTS*CNT_W-1:0] loop_pend_base_tr;
  reg  [     SLOTS*CNT_W-1:0] loop_pend_cnt_tr;
  reg  [    SLOTS*CONF_W-1:0] loop_pend_conf_tr;
  reg  [     SLOTS*SLOTS-1:0] loop_pend_base_eq_tr;
  reg  [     SLOTS*SLOTS-1:0] loop_pend_base_ge_tr;
  reg  [     SLOTS*SLOTS-1:0] loop_pend_cnt_eq_tr;
  reg  [     SLOTS*SLOTS-1:0] loop_pend_cnt_ge_tr;
  wire [      SLOTS*ID_W-1:0] loop_pend_id_tr;
  wire [     SLOTS*CNT_W-1:0] loop_pend_trip_tr;
  wire [           SLOTS-1:0] loop_pend_sure_tr;
  wire [           SLOTS-1:0] loop_pend_weak_tr;

  // Pending slots that write the recorded entry and the allocation ways of
  // each training slot, and the ways of each P2 set, pending slot s of
  // reader slot k (and way w) at bit (k * WAYS + w) * SLOTS + s, and those
  // of them that allocate
  wire [     SLOTS*SLOTS-1:0] loop_pend_at_tr;
  wire [     SLOTS*SLOTS-1:0] loop_pend_at_new_tr;
  wire [SLOTS*WAYS*SLOTS-1:0] loop_pend_way_tr;
  wire [SLOTS*WAYS*SLOTS-1:0] loop_pend_look_p2;
  wire [SLOTS*WAYS*SLOTS-1:0] loop_pend_look_new_p2;

  genvar pend;
  genvar reader_slot;

  generate
    for (pend = 0; pend < SLOTS; pend = pend + 1) begin : g_pend_fields
      wire [ SRC_W-1:0] src = loop_pend_src_tr[pend*SRC_W+:SRC_W];

      // The source is one-hot, and zero for an allocation
      wire [ CNT_W-1:0] trip_base = {CNT_W{src[SRC_BASE]}} & loop_pend_base_tr[pend*CNT_W+:CNT_W];
      wire [ CNT_W-1:0] trip_count = loop_pick_cnt(src[SRC_CNT+:SLOTS], loop_pend_cnt_tr);
      wire [ CNT_W-1:0] trip = trip_base | trip_count;
      wire [CONF_W-1:0] conf = loop_pend_conf_tr[pend*CONF_W+:CONF_W];

      assign loop_pend_id_tr[pend*ID_W+:ID_W] = loop_pend_new_tr[pend]
          ? {loop_pend_set_tr[pend*SET_W+:SET_W], loop_pend_wway_tr[pend*WAY_W+:WAY_W]}
          : loop_pend_rec_tr[pend*ID_W+:ID_W];
      assign loop_pend_trip_tr[pend*CNT_W+:CNT_W] = trip;
      assign loop_pend_sure_tr[pend] = (conf == CONF_MAX) & (|trip);
      assign loop_pend_weak_tr[pend] = (conf == {CONF_W{1'b0}});
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Pending write selects
  // ---------------------------------------------------------------------------

  // Last slot of a set of pending writers, which wins as at the commit
  function [SLOTS-1:0] loop_last;
    input [SLOTS-1:0] loop_hits;
    integer index;
    reg     later;
    begin
      loop_last = {SLOTS{1'b0}};
      later     = 1'b0;
      for (index = SLOTS - 1; index >= 0; index = index - 1) begin
        loop_last[index] = loop_hits[index] & ~later;
        later            = later | loop_hits[index];
      end
    end
  endfunction

  function [TAG_W-1:0] loop_pick_tag;
    input [SLOTS-1:0] loop_pick;
    input [SLOTS*TAG_W-1:0] loop_values;
    integer index;
    begin
      loop_pick_tag = {TAG_W{1'b0}};
      for (index = 0; index < SLOTS; index = index + 1) begin
        loop_pick_tag = loop_pick_tag | ({TAG_W{loop_pick[index]}} & loop_values[index*TAG_W+:TAG_W]);
      end
    end
  endfunction

  function [CNT_W-1:0] loop_pick_cnt;
    input [SLOTS-1:0] loop_pick;
    input [SLOTS*CNT_W-1:0] loop_values;
    integer index;
    begin
      loop_pick_cnt = {CNT_W{1'b0}};
      for (index = 0; index < SLOTS; index = index + 1) begin
        loop_pick_cnt = loop_pick_cnt | ({CNT_W{loop_pick[index]}} & loop_values[index*CNT_W+:CNT_W]);
      end
    end
  endfunction

  function [CONF_W-1:0] loop_pick_conf;
    input [SLOTS-1:0] loop_pick;
    input [SLOTS*CONF_W-1:0] loop_values;
    integer index;
    begin
      loop_pick_conf = {CONF_W{1'b0}};
      for (index = 0; index < SLOTS; index = index + 1) begin
        loop_pick_conf = loop_pick_conf
                       | ({CONF_W{loop_pick[index]}} & loop_values[index*CONF_W+:CONF_W]);
      end
    end
  endfunction

  // ===========================================================================
  // P1 set and tag of the usable conditional slots, A0, A1, B0, B1
  // ===========================================================================

  wire [  AKB_KEY_W-1:0] loop_key_p1 = pipe_hart_p1 ? ctl_key1 : ctl_key0;
  wire                   loop_level = (ctl_level == AKB_LVL_LOOP);
  wire [      SLOTS-1:0] loop_look_p1;
  wire [SLOTS*SET_W-1:0] loop_set_p1;
  wire [SLOTS*TAG_W-1:0] loop_tag_p1;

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
  reg                   loop_hart_p2;
  reg [SLOTS*SET_W-1:0] loop_set_p2;
  reg [SLOTS*TAG_W-1:0] loop_tag_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_look_p2 <= {SLOTS{1'b0}};
      loop_hart_p2 <= 1'b0;
    end else begin
      loop_look_p2 <= loop_look_p1;
      loop_hart_p2 <= pipe_hart_p1;
    end
  end

  always @(posedge clk) begin
    if (|loop_look_p1) begin
      loop_set_p2 <= loop_set_p1;
      loop_tag_p2 <= loop_tag_p1;
    end
  end

  // Sets of the next P2 cycle, for the pending write flags
  wire [SLOTS*SET_W-1:0] loop_set_next_p1 = (|loop_look_p1) ? loop_set_p1 : loop_set_p2;

  // ===========================================================================
  // P2 tag compare
  // ===========================================================================
  // The compare reads the table flops under the pending write, so a P1 pair
  // sees the training write of its own P1 cycle and nothing later.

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
      wire    [     SLOTS-1:0] loop_pend_same;

      for (pend = 0; pend < SLOTS; pend = pend + 1) begin : g_pend_tag
        assign loop_pend_same[pend] = (loop_pend_tag_tr[pend*TAG_W+:TAG_W] ==
                                       loop_tag_p2[slot*TAG_W+:TAG_W]);
      end

      // Ways of the set, read beside the tag compare
      for (way = 0; way < WAYS; way = way + 1) begin : g_way
        localparam [WAY_W-1:0] WAY_ID = way;
        wire [ID_W-1:0] loop_entry = {loop_set, WAY_ID};
        wire [SLOTS-1:0] loop_pend_hit = loop_pend_look_p2[(slot*WAYS+way)*SLOTS+:SLOTS];

        // Pending write of the way, tag from its last allocation
        wire [SLOTS-1:0] loop_pend_last = loop_last(loop_pend_hit);
        wire [SLOTS-1:0] loop_pend_placed = loop_last(
            loop_pend_look_new_p2[(slot*WAYS+way)*SLOTS+:SLOTS]
        );
        wire loop_written = |loop_pend_hit;
        wire loop_placed = |loop_pend_placed;

        wire loop_stored_match = (loop_written | loop_valid[loop_entry]) &
                                 (loop_tag[loop_entry*TAG_W+:TAG_W] ==
                                  loop_tag_p2[slot*TAG_W+:TAG_W]);
        wire loop_stored_sure = (loop_conf[loop_entry*CONF_W+:CONF_W] == CONF_MAX) &
                                (|loop_trip[loop_entry*CNT_W+:CNT_W]);

        assign loop_match[way] = loop_placed ? (|(loop_pend_placed & loop_pend_same))
                                             : loop_stored_match;
        assign loop_way_dir[way] = loop_written ? (|(loop_pend_last & loop_pend_dir_tr))
                                                : loop_dir[loop_entry];
        assign loop_way_trip[way*CNT_W+:CNT_W] = loop_written ? loop_pick_cnt(
            loop_pend_last, loop_pend_trip_tr
        ) : loop_trip[loop_entry*CNT_W+:CNT_W];
        assign loop_way_sure[way] = loop_written ? (|(loop_pend_last & loop_pend_sure_tr))
                                                 : loop_stored_sure;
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

  // akb_hist reads the count of each entry before the hits are filtered
  assign loop_id_p2 = loop_entry_p2;

  // ---------------------------------------------------------------------------
  // Hits on an entry that an earlier slot of the pair hit are dropped
  // ---------------------------------------------------------------------------
  // A dropped slot is a miss, so a pair moves the count of an entry at most
  // once. The P2 compares below rely on that.

  wire [     SLOTS-1:0] loop_hit_p2;
  wire [SLOTS*ID_W-1:0] loop_id_filt_p2;
  wire [     SLOTS-1:0] loop_dir_p2;
  wire [     SLOTS-1:0] loop_sure_p2;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_keep
      wire [ ID_W-1:0] id = loop_entry_p2[slot*ID_W+:ID_W];
      wire [SLOTS-1:0] shared;

      for (prior = 0; prior < SLOTS; prior = prior + 1) begin : g_prior
        if (prior < slot) begin : g_earlier
          assign shared[prior] = loop_match_p2[prior] & (loop_entry_p2[prior*ID_W+:ID_W] == id);
        end else begin : g_later
          assign shared[prior] = 1'b0;
        end
      end

      wire hit = loop_match_p2[slot] & ~(|shared);

      assign loop_hit_p2[slot] = hit;
      assign loop_id_filt_p2[slot*ID_W+:ID_W] = {ID_W{hit}} & id;
      assign loop_dir_p2[slot] = hit & loop_dir_sel_p2[slot];
      assign loop_sure_p2[slot] = hit & loop_sure_sel_p2[slot];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Trip compares against every count that P3 can see
  // ---------------------------------------------------------------------------
  // The count is that of H_final in P2. By P3 the commit of the older pair
  // can have added one to it or cleared it, so the trip is compared with all
  // three values here and P3 picks one.

  wire [SLOTS-1:0] loop_eq_cnt_p2;
  wire [SLOTS-1:0] loop_eq_inc_p2;
  wire [SLOTS-1:0] loop_eq_zero_p2;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_trip_p2
      wire [CNT_W-1:0] cnt = hist_loop_cnt_p2[slot*CNT_W+:CNT_W];
      wire [CNT_W-1:0] trip = loop_trip_sel_p2[slot*CNT_W+:CNT_W];

      // One more, saturating, is compared as the trip less one, which is
      // formed beside the count read
      wire [CNT_W-1:0] trip_less = trip - CNT_ONE;
      wire trip_zero = (trip == {CNT_W{1'b0}});
      wire inc_eq = ((cnt == trip_less) & ~trip_zero) | ((cnt == CNT_MAX) & (trip == CNT_MAX));

      assign loop_eq_cnt_p2[slot]  = (cnt == trip);
      assign loop_eq_inc_p2[slot]  = inc_eq;
      assign loop_eq_zero_p2[slot] = trip_zero;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Count update of the older pair
  // ---------------------------------------------------------------------------
  // The commit bus of this cycle carries the pair in P3. Its write of the
  // count of each P2 slot's entry is taken as H_final takes it: lane 0 owns
  // the bus and lane 1 is zero unless it commits. No other write of H_final
  // meets a P2 pair that reaches P3, because a redirect kills the hart's
  // stages and a parked block has none behind it.

  wire [SLOTS-1:0] loop_cmt_hit;
  wire [SLOTS-1:0] loop_cmt_cont;
  wire [SLOTS*ID_W-1:0] loop_cmt_id;
  wire loop_cmt_own = pipe_cmt_valid[0] & (pipe_cmt_hart == loop_hart_p2);

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_cmt
      localparam integer LANE = slot / AKB_SLOTS;
      localparam integer BASE = LANE * CE_W + AKB_CE_SLOT_LSB + (slot % AKB_SLOTS) * AKB_CS_W;

      assign loop_cmt_hit[slot] = pipe_cmt_entry[BASE+AKB_CS_VALID_BIT]
                                & ~pipe_cmt_entry[LANE*CE_W+AKB_CE_BLANK_BIT]
                                & pipe_cmt_entry[BASE+AKB_CS_REACH_BIT]
                                & pipe_cmt_entry[BASE+AKB_CS_LHIT_BIT];
      assign loop_cmt_cont[slot] = (pipe_cmt_entry[BASE+AKB_CS_TAKEN_BIT]
                                 == pipe_cmt_entry[BASE+AKB_CS_LDIR_BIT]);
      assign loop_cmt_id[slot*ID_W+:ID_W] = pipe_cmt_entry[BASE+AKB_CS_LID_LSB+:ID_W];
    end
  endgenerate

  wire [SLOTS-1:0] loop_older_inc_p2;
  wire [SLOTS-1:0] loop_older_zero_p2;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_older
      wire [ ID_W-1:0] id = loop_entry_p2[slot*ID_W+:ID_W];
      wire [SLOTS-1:0] same;

      for (source = 0; source < SLOTS; source = source + 1) begin : g_source
        assign same[source] = loop_cmt_hit[source] & (loop_cmt_id[source*ID_W+:ID_W] == id);
      end

      assign loop_older_inc_p2[slot]  = loop_cmt_own & (|(same & loop_cmt_cont));
      assign loop_older_zero_p2[slot] = loop_cmt_own & (|(same & ~loop_cmt_cont));
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // P3 registers
  // ---------------------------------------------------------------------------

  reg [     SLOTS-1:0] loop_hit_p3_q;
  reg [SLOTS*ID_W-1:0] loop_id_p3_q;
  reg [     SLOTS-1:0] loop_dir_p3_q;
  reg [     SLOTS-1:0] loop_sure_p3;
  reg [     SLOTS-1:0] loop_eq_cnt_p3;
  reg [     SLOTS-1:0] loop_eq_inc_p3;
  reg [     SLOTS-1:0] loop_eq_zero_p3;
  reg [     SLOTS-1:0] loop_older_inc_p3;
  reg [     SLOTS-1:0] loop_older_zero_p3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_hit_p3_q <= {SLOTS{1'b0}};
    end else begin
      loop_hit_p3_q <= loop_hit_p2;
    end
  end

  always @(posedge clk) begin
    loop_id_p3_q       <= loop_id_filt_p2;
    loop_dir_p3_q      <= loop_dir_p2;
    loop_sure_p3       <= loop_sure_p2;
    loop_eq_cnt_p3     <= loop_eq_cnt_p2;
    loop_eq_inc_p3     <= loop_eq_inc_p2;
    loop_eq_zero_p3    <= loop_eq_zero_p2;
    loop_older_inc_p3  <= loop_older_inc_p2;
    loop_older_zero_p3 <= loop_older_zero_p2;
  end

  // ===========================================================================
  // P3 prediction
  // ===========================================================================

  wire [SLOTS-1:0] loop_exit_p3;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_pred
      assign loop_exit_p3[slot] = loop_older_zero_p3[slot] ? loop_eq_zero_p3[slot]
                                : loop_older_inc_p3[slot] ? loop_eq_inc_p3[slot]
                                : loop_eq_cnt_p3[slot];

      assign loop_pred_p3[slot] = loop_hit_p3_q[slot] & (loop_dir_p3_q[slot] ^ loop_exit_p3[slot]);
      assign loop_use_p3[slot] = loop_hit_p3_q[slot] & loop_sure_p3[slot] & loop_level;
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
  // commit gates only the load of the pending write at its end. The table
  // that the chain starts from is the flops under the pending write of the
  // job before (Table). The hashes take the key of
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

      // Table flops, read through the one-hot copy of the id
      reg stored_valid;
      reg [TAG_W-1:0] stored_tag;
      reg stored_dir;
      reg [CNT_W-1:0] stored_trip;
      reg [CONF_W-1:0] stored_conf;
      integer index;

      always @(*) begin
        stored_valid = 1'b0;
        stored_tag   = {TAG_W{1'b0}};
        stored_dir   = 1'b0;
        stored_trip  = {CNT_W{1'b0}};
        stored_conf  = {CONF_W{1'b0}};
        for (index = 0; index < ENTRIES; index = index + 1) begin
          stored_valid = stored_valid | (hot[index] & loop_valid[index]);
          stored_tag   = stored_tag | ({TAG_W{hot[index]}} & loop_tag[index*TAG_W+:TAG_W]);
          stored_dir   = stored_dir | (hot[index] & loop_dir[index]);
          stored_trip  = stored_trip | ({CNT_W{hot[index]}} & loop_trip[index*CNT_W+:CNT_W]);
          stored_conf  = stored_conf | ({CONF_W{hot[index]}} & loop_conf[index*CONF_W+:CONF_W]);
        end
      end

      // Pending write of the recorded entry, beside the flop read
      wire [SLOTS-1:0] pend_hit = loop_pend_at_tr[slot*SLOTS+:SLOTS];
      wire [SLOTS-1:0] pend_same;
      wire [SLOTS-1:0] pend_eq;
      wire [SLOTS-1:0] pend_ge;

      // The trip compares of the pending write were made at its commit, one
      // for each trip source, and its source picks one
      for (pend = 0; pend < SLOTS; pend = pend + 1) begin : g_pend
        localparam integer AT = slot * SLOTS + pend;
        wire [SRC_W-1:0] src = loop_pend_src_tr[pend*SRC_W+:SRC_W];
        wire [SLOTS-1:0] cnt_eq = loop_pend_cnt_eq_tr[slot*SLOTS+:SLOTS];
        wire [SLOTS-1:0] cnt_ge = loop_pend_cnt_ge_tr[slot*SLOTS+:SLOTS];

        assign pend_same[pend] = (loop_pend_tag_tr[pend*TAG_W+:TAG_W] == tag);
        assign pend_eq[pend] = (src[SRC_BASE] & loop_pend_base_eq_tr[AT])
                             | (src[SRC_ZERO] & loop_cnt_zero_tr[slot])
                             | (|(src[SRC_CNT+:SLOTS] & cnt_eq));
        assign pend_ge[pend] = (src[SRC_BASE] & loop_pend_base_ge_tr[AT]) | src[SRC_ZERO]
                             | (|(src[SRC_CNT+:SLOTS] & cnt_ge));
      end

      wire [SLOTS-1:0] pend_last = loop_last(pend_hit);
      wire [SLOTS-1:0] pend_placed = loop_last(loop_pend_at_new_tr[slot*SLOTS+:SLOTS]);
      wire written = |pend_hit;
      wire placed = |pend_placed;

      // Table as it stands after the pending write
      wire base_valid = written | stored_valid;
      wire base_same = placed ? (|(pend_placed & pend_same)) : (stored_tag == tag);
      wire base_dir = written ? (|(pend_last & loop_pend_dir_tr)) : stored_dir;
      wire [CNT_W-1:0] base_trip = written ? loop_pick_cnt(
          pend_last, loop_pend_trip_tr
      ) : stored_trip;
      wire [CONF_W-1:0] base_conf = written ? loop_pick_conf(
          pend_last, loop_pend_conf_tr
      ) : stored_conf;
      wire [WAYS-1:0] base_free;
      wire [WAYS-1:0] base_weak;

      // The trip a slot sees is the stored one, zero after an allocation, or
      // the count of an earlier slot that moved it. The count is compared
      // with every one of them here, and the view carries only which one it
      // holds, to keep the trip compares off the chain of slots.
      wire [SRC_W-1:0] src_eq;
      wire [SRC_W-1:0] src_ge;

      // Trip of the recorded entry
      assign src_eq[SRC_BASE] = written ? (|(pend_last & pend_eq)) : (cnt == stored_trip);
      assign src_ge[SRC_BASE] = written ? (|(pend_last & pend_ge)) : (cnt >= stored_trip);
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
      // and laid under the pending write
      for (way = 0; way < WAYS; way = way + 1) begin : g_way
        wire [ SETS-1:0] valid_ways;
        wire [ SETS-1:0] weak_ways;
        wire [SLOTS-1:0] pend_way = loop_pend_way_tr[(slot*WAYS+way)*SLOTS+:SLOTS];

        for (entry = 0; entry < SETS; entry = entry + 1) begin : g_set
          assign valid_ways[entry] = loop_valid[entry*WAYS+way];
          assign weak_ways[entry]  = (loop_conf[(entry*WAYS+way)*CONF_W+:CONF_W] == {CONF_W{1'b0}});
        end

        wire [SLOTS-1:0] pend_way_last = loop_last(pend_way);

        assign base_free[way] = ~(|pend_way) & ~|(set_hot & valid_ways);
        assign base_weak[way] = (|pend_way) ? (|(pend_way_last & loop_pend_weak_tr))
                                            : (|(set_hot & weak_ways));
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
      wire [SRC_W-1:0] wsrc = (~we | fresh) ? ONE_ZERO
                            : moved ? ({{(SRC_W - 1) {1'b0}}, 1'b1} << (SRC_CNT + slot)) : view_src;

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

  // Write data of each slot. The pending write forms the trip from its
  // source and the id from the record, set and way, so the rule's trip and
  // id go only to the bound checker, which holds the two forms equal.
  wire [       SLOTS-1:0] loop_wdir_tr;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ SLOTS*CNT_W-1:0] loop_wtrip_tr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLOTS*CONF_W-1:0] loop_wconf_tr;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_wdata
      assign loop_wdir_tr[slot] = g_train[slot].wdir;
      assign loop_wtrip_tr[slot*CNT_W+:CNT_W] = g_train[slot].wtrip;
      assign loop_wconf_tr[slot*CONF_W+:CONF_W] = g_train[slot].wconf;
    end
  endgenerate

  // Slot outcomes at the commit
  wire [      SLOTS-1:0] loop_we_tr;
  wire [      SLOTS-1:0] loop_new_tr;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ SLOTS*ID_W-1:0] loop_wid_tr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLOTS*WAY_W-1:0] loop_wway_tr;
  wire [SLOTS*SRC_W-1:0] loop_wsrc_tr;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_outcome
      assign loop_we_tr[slot] = trn_loop_valid & g_train[slot].we;
      assign loop_new_tr[slot] = trn_loop_valid & g_train[slot].fresh;
      assign loop_wid_tr[slot*ID_W+:ID_W] = g_train[slot].wid;
      assign loop_wway_tr[slot*WAY_W+:WAY_W] = g_train[slot].wway;
      assign loop_wsrc_tr[slot*SRC_W+:SRC_W] = g_train[slot].wsrc;
    end
  endgenerate

  // Views of the table that each slot starts from, for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       SLOTS-1:0] loop_base_valid_tr;
  wire [       SLOTS-1:0] loop_base_same_tr;
  wire [       SLOTS-1:0] loop_base_dir_tr;
  wire [ SLOTS*CNT_W-1:0] loop_base_trip_tr;
  wire [SLOTS*CONF_W-1:0] loop_base_conf_tr;
  wire [       SLOTS-1:0] loop_base_eq_tr;
  wire [       SLOTS-1:0] loop_base_ge_tr;
  wire [  SLOTS*WAYS-1:0] loop_base_free_tr;
  wire [  SLOTS*WAYS-1:0] loop_base_weak_tr;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_base
      assign loop_base_valid_tr[slot]               = g_train[slot].base_valid;
      assign loop_base_same_tr[slot]                = g_train[slot].base_same;
      assign loop_base_dir_tr[slot]                 = g_train[slot].base_dir;
      assign loop_base_trip_tr[slot*CNT_W+:CNT_W]   = g_train[slot].base_trip;
      assign loop_base_conf_tr[slot*CONF_W+:CONF_W] = g_train[slot].base_conf;
      assign loop_base_eq_tr[slot]                  = g_train[slot].src_eq[SRC_BASE];
      assign loop_base_ge_tr[slot]                  = g_train[slot].src_ge[SRC_BASE];
      assign loop_base_free_tr[slot*WAYS+:WAYS]     = g_train[slot].base_free;
      assign loop_base_weak_tr[slot*WAYS+:WAYS]     = g_train[slot].base_weak;
    end
  endgenerate

  // ===========================================================================
  // Pending write
  // ===========================================================================
  // The register runs on the table clock, and reset and the sweep drop it
  // together with the table. The reader flags are worked out for the job and
  // the P2 sets of the next cycle, which is always a table clock cycle: a
  // commit holds a job in the buffer, so the drain that leaves LOOP level
  // ends one cycle later at the earliest. The bound checker asserts this.

  // Id compares of each slot with the readers of the next cycle, for the
  // reader flags, split by hits and allocations. A hit writes its recorded
  // id and an allocation its set and way, so the late way meets only two-bit
  // compares in the next cycle. The split keeps the allocation flag of the
  // pending write, which the table write reads, off the reader paths.
  wire    [           SLOTS-1:0] loop_update_tr = loop_we_tr & ~loop_new_tr;
  reg     [     SLOTS*SLOTS-1:0] loop_rec_at_nx;
  reg     [     SLOTS*SLOTS-1:0] loop_set_at_nx;
  reg     [     SLOTS*SLOTS-1:0] loop_set_way_nx;
  reg     [SLOTS*WAYS*SLOTS-1:0] loop_rec_way_nx;
  reg     [     SLOTS*SLOTS-1:0] loop_set_look_nx;
  reg     [SLOTS*WAYS*SLOTS-1:0] loop_rec_look_nx;
  integer                        writer;
  integer                        reader;
  integer                        reader_way;

  always @(*) begin
    loop_rec_way_nx  = {SLOTS * WAYS * SLOTS{1'b0}};
    loop_rec_look_nx = {SLOTS * WAYS * SLOTS{1'b0}};
    for (writer = 0; writer < SLOTS; writer = writer + 1) begin
      for (reader = 0; reader < SLOTS; reader = reader + 1) begin
        loop_rec_at_nx[reader*SLOTS+writer] = loop_update_tr[writer]
            & (loop_id_tr[writer*ID_W+:ID_W] == loop_id_nx[reader*ID_W+:ID_W]);
        loop_set_at_nx[reader*SLOTS+writer] = loop_new_tr[writer]
            & (loop_pset_tr[writer*SET_W+:SET_W] == loop_id_nx[reader*ID_W+WAY_W+:SET_W]);
        loop_set_way_nx[reader*SLOTS+writer] = loop_new_tr[writer]
            & (loop_pset_tr[writer*SET_W+:SET_W] == loop_pset_nx[reader*SET_W+:SET_W]);
        loop_set_look_nx[reader*SLOTS+writer] = loop_new_tr[writer]
            & (loop_pset_tr[writer*SET_W+:SET_W] == loop_set_next_p1[reader*SET_W+:SET_W]);
        for (reader_way = 0; reader_way < WAYS; reader_way = reader_way + 1) begin
          loop_rec_way_nx[(reader*WAYS+reader_way)*SLOTS+writer] = loop_update_tr[writer]
              & (loop_id_tr[writer*ID_W+:ID_W]
                 == {loop_pset_nx[reader*SET_W+:SET_W], reader_way[WAY_W-1:0]});
          loop_rec_look_nx[(reader*WAYS+reader_way)*SLOTS+writer] = loop_update_tr[writer]
              & (loop_id_tr[writer*ID_W+:ID_W]
                 == {loop_set_next_p1[reader*SET_W+:SET_W], reader_way[WAY_W-1:0]});
        end
      end
    end
  end

  reg  [     SLOTS*SLOTS-1:0] loop_rec_at_tr;
  reg  [     SLOTS*SLOTS-1:0] loop_set_at_tr;
  reg  [     SLOTS*SLOTS-1:0] loop_set_way_tr;
  reg  [SLOTS*WAYS*SLOTS-1:0] loop_rec_way_tr;
  reg  [     SLOTS*SLOTS-1:0] loop_set_look_p2;
  reg  [SLOTS*WAYS*SLOTS-1:0] loop_rec_look_p2;

  // Base trip of each slot, the trip source SRC_BASE of its record
  wire [     SLOTS*CNT_W-1:0] loop_base_trip_nx;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_base_trip
      assign loop_base_trip_nx[slot*CNT_W+:CNT_W] = g_train[slot].base_trip;
    end
  endgenerate

  // Counts of the next job against every trip source of this one, reader
  // slot k and source slot j at bit k * SLOTS + j
  reg [SLOTS*SLOTS-1:0] loop_trip_base_eq_nx;
  reg [SLOTS*SLOTS-1:0] loop_trip_base_ge_nx;
  reg [SLOTS*SLOTS-1:0] loop_trip_cnt_eq_nx;
  reg [SLOTS*SLOTS-1:0] loop_trip_cnt_ge_nx;

  integer count_slot;
  integer source_slot;

  always @(*) begin
    for (count_slot = 0; count_slot < SLOTS; count_slot = count_slot + 1) begin
      for (source_slot = 0; source_slot < SLOTS; source_slot = source_slot + 1) begin
        loop_trip_base_eq_nx[count_slot*SLOTS+source_slot] =
            (loop_cnt_nx[count_slot*CNT_W+:CNT_W] == loop_base_trip_nx[source_slot*CNT_W+:CNT_W]);
        loop_trip_base_ge_nx[count_slot*SLOTS+source_slot] =
            (loop_cnt_nx[count_slot*CNT_W+:CNT_W] >= loop_base_trip_nx[source_slot*CNT_W+:CNT_W]);
        loop_trip_cnt_eq_nx[count_slot*SLOTS+source_slot] =
            (loop_cnt_nx[count_slot*CNT_W+:CNT_W] == loop_cnt_tr[source_slot*CNT_W+:CNT_W]);
        loop_trip_cnt_ge_nx[count_slot*SLOTS+source_slot] =
            (loop_cnt_nx[count_slot*CNT_W+:CNT_W] >= loop_cnt_tr[source_slot*CNT_W+:CNT_W]);
      end
    end
  end

  always @(posedge clk_tables or negedge rst_n) begin
    if (!rst_n) begin
      loop_pend_we_tr  <= {SLOTS{1'b0}};
      loop_rec_at_tr   <= {SLOTS * SLOTS{1'b0}};
      loop_set_at_tr   <= {SLOTS * SLOTS{1'b0}};
      loop_set_way_tr  <= {SLOTS * SLOTS{1'b0}};
      loop_rec_way_tr  <= {SLOTS * WAYS * SLOTS{1'b0}};
      loop_set_look_p2 <= {SLOTS * SLOTS{1'b0}};
      loop_rec_look_p2 <= {SLOTS * WAYS * SLOTS{1'b0}};
    end else if (ctl_sweep) begin
      loop_pend_we_tr  <= {SLOTS{1'b0}};
      loop_rec_at_tr   <= {SLOTS * SLOTS{1'b0}};
      loop_set_at_tr   <= {SLOTS * SLOTS{1'b0}};
      loop_set_way_tr  <= {SLOTS * SLOTS{1'b0}};
      loop_rec_way_tr  <= {SLOTS * WAYS * SLOTS{1'b0}};
      loop_set_look_p2 <= {SLOTS * SLOTS{1'b0}};
      loop_rec_look_p2 <= {SLOTS * WAYS * SLOTS{1'b0}};
    end else begin
      loop_pend_we_tr  <= loop_we_tr;
      loop_rec_at_tr   <= loop_rec_at_nx;
      loop_set_at_tr   <= loop_set_at_nx;
      loop_set_way_tr  <= loop_set_way_nx;
      loop_rec_way_tr  <= loop_rec_way_nx;
      loop_set_look_p2 <= loop_set_look_nx;
      loop_rec_look_p2 <= loop_rec_look_nx;
    end
  end

  always @(posedge clk_tables) begin
    if (trn_loop_valid) begin
      loop_pend_new_tr <= loop_new_tr;
      loop_pend_rec_tr <= loop_id_tr;
      loop_pend_set_tr <= loop_pset_tr;
      loop_pend_wway_tr <= loop_wway_tr;
      loop_pend_tag_tr <= loop_ptag_tr;
      loop_pend_dir_tr <= loop_wdir_tr;
      loop_pend_src_tr <= loop_wsrc_tr;
      loop_pend_base_tr <= loop_base_trip_nx;
      loop_pend_cnt_tr <= loop_cnt_tr;
      loop_pend_conf_tr <= loop_wconf_tr;
      loop_pend_base_eq_tr <= loop_trip_base_eq_nx;
      loop_pend_base_ge_tr <= loop_trip_base_ge_nx;
      loop_pend_cnt_eq_tr <= loop_trip_cnt_eq_nx;
      loop_pend_cnt_ge_tr <= loop_trip_cnt_ge_nx;
    end
  end

  // Reader flags
  generate
    for (reader_slot = 0; reader_slot < SLOTS; reader_slot = reader_slot + 1) begin : g_reader
      for (pend = 0; pend < SLOTS; pend = pend + 1) begin : g_writer
        localparam integer AT = reader_slot * SLOTS + pend;
        wire [WAY_W-1:0] pend_way = loop_pend_wway_tr[pend*WAY_W+:WAY_W];
        wire at_new = loop_set_at_tr[AT] & (pend_way == loop_id_tr[reader_slot*ID_W+:WAY_W]);

        assign loop_pend_at_new_tr[AT] = at_new;
        assign loop_pend_at_tr[AT] = loop_rec_at_tr[AT] | at_new;

        for (way = 0; way < WAYS; way = way + 1) begin : g_way
          localparam [WAY_W-1:0] WAY_ID = way;
          localparam integer BIT = (reader_slot * WAYS + way) * SLOTS + pend;
          wire look_new = loop_set_look_p2[AT] & (pend_way == WAY_ID);

          assign loop_pend_way_tr[BIT] = loop_rec_way_tr[BIT]
                                       | (loop_set_way_tr[AT] & (pend_way == WAY_ID));
          assign loop_pend_look_new_p2[BIT] = look_new;
          assign loop_pend_look_p2[BIT] = loop_rec_look_p2[BIT] | look_new;
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Table update
  // ===========================================================================
  // The last pending slot that writes an entry wins, because each slot was
  // worked out on the result of the slots before it. A hit finds the tag it
  // would write, so only an allocation writes one. Reset and the whole sweep
  // clear every field, which leaves the same table as a clear at the start
  // because no job runs during a sweep.

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      localparam [ID_W-1:0] ENTRY_ID = entry;

      wire [SLOTS-1:0] sel;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_sel
        assign sel[slot] = loop_pend_we_tr[slot] & (loop_pend_id_tr[slot*ID_W+:ID_W] == ENTRY_ID);
      end

      wire [ SLOTS-1:0] pick = loop_last(sel);
      wire [ SLOTS-1:0] tag_pick = loop_last(sel & loop_pend_new_tr);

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
        end else if (|sel) begin
          loop_valid_q <= 1'b1;
          if (|tag_pick) loop_tag_q <= loop_pick_tag(tag_pick, loop_pend_tag_tr);
          loop_dir_q  <= |(pick & loop_pend_dir_tr);
          loop_trip_q <= loop_pick_cnt(pick, loop_pend_trip_tr);
          loop_conf_q <= loop_pick_conf(pick, loop_pend_conf_tr);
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
