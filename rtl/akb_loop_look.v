// =============================================================================
// akb_loop_look.v
// Loop table lookup and prediction, P1 to P3
// =============================================================================

module akb_loop_look (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  1:0] ctl_level,
    input  wire [ 31:0] ctl_key0,
    input  wire [ 31:0] ctl_key1,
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
    // Table flops and the pending write over them
    input  wire [ 63:0] loop_valid,
    input  wire [639:0] loop_tag,
    input  wire [ 63:0] loop_dir,
    input  wire [639:0] loop_trip,
    input  wire [127:0] loop_conf,
    input  wire [ 39:0] loop_pend_tag_tr,
    input  wire [  3:0] loop_pend_dir_tr,
    input  wire [ 39:0] loop_pend_trip_tr,
    input  wire [  3:0] loop_pend_sure_tr,
    input  wire [ 63:0] loop_pend_look_p2,
    input  wire [ 63:0] loop_pend_look_new_p2,
    // Sets of the next P2 cycle
    output wire [ 15:0] loop_set_next_p1,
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
  `include "akb_loop_last.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOTS = AKB_LANES * AKB_SLOTS;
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

  genvar slot;
  genvar way;
  genvar prior;
  genvar source;
  genvar pend;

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
  assign loop_set_next_p1 = (|loop_look_p1) ? loop_set_p1 : loop_set_p2;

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
        wire [SLOTS-1:0] loop_pend_last = akb_loop_last(loop_pend_hit);
        wire [SLOTS-1:0] loop_pend_placed = akb_loop_last(
            loop_pend_look_new_p2[(slot*WAYS+way)*SLOTS+:SLOTS]
        );
        wire loop_written = |loop_pend_hit;
        wire loop_placed = |loop_pend_placed;
        wire [CNT_W-1:0] loop_pend_trip;

        akb_onehot_mux #(
            .WIDTH(CNT_W),
            .WAYS (SLOTS)
        ) u_pend_trip (
            .mux_sel(loop_pend_last),
            .mux_in (loop_pend_trip_tr),
            .mux_out(loop_pend_trip)
        );

        wire loop_stored_match = (loop_written | loop_valid[loop_entry]) &
                                 (loop_tag[loop_entry*TAG_W+:TAG_W] ==
                                  loop_tag_p2[slot*TAG_W+:TAG_W]);
        wire loop_stored_sure = (loop_conf[loop_entry*CONF_W+:CONF_W] == CONF_MAX) &
                                (|loop_trip[loop_entry*CNT_W+:CNT_W]);

        assign loop_match[way] = loop_placed ? (|(loop_pend_placed & loop_pend_same))
                                             : loop_stored_match;
        assign loop_way_dir[way] = loop_written ? (|(loop_pend_last & loop_pend_dir_tr))
                                                : loop_dir[loop_entry];
        assign loop_way_trip[way*CNT_W+:CNT_W] = loop_written ? loop_pend_trip
                                                              : loop_trip[loop_entry*CNT_W+:CNT_W];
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

endmodule
