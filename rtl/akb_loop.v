// =============================================================================
// akb_loop.v
// Four-way loop predictor with commit-time training
// =============================================================================

module akb_loop (
    input  wire        clk,
    input  wire        clk_tables,
    input  wire        rst_n,
    input  wire [ 1:0] ctl_level,
    input  wire [31:0] ctl_key0,
    input  wire [31:0] ctl_key1,
    input  wire        ctl_sweep,
    input  wire        pipe_valid_p1,
    input  wire        pipe_hart_p1,
    input  wire [46:0] pipe_pc_p1,
    input  wire        pipe_blank_p1,
    input  wire        btb_s0_valid_p1,
    input  wire [ 3:0] btb_s0_off_p1,
    input  wire [ 2:0] btb_s1_type_p1,
    input  wire [ 3:0] btb_s1_off_p1,
    input  wire [19:0] hist_loop_cnt_p3,
    input  wire        trn_loop_valid,
    input  wire        trn_loop_hart,
    input  wire [ 1:0] trn_loop_slot_valid,
    input  wire [93:0] trn_loop_pc,
    input  wire [ 1:0] trn_loop_taken,
    input  wire [ 1:0] trn_loop_hit,
    input  wire [11:0] trn_loop_id,
    input  wire [19:0] trn_loop_cnt,
    input  wire [ 1:0] trn_loop_alloc,
    output wire [ 1:0] loop_hit_p3,
    output wire [11:0] loop_id_p3,
    output wire [ 1:0] loop_dir_p3,
    output wire [ 1:0] loop_use_p3,
    output wire [ 1:0] loop_pred_p3
);

  // Shared definitions, not all of which are used here
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "akb_defs.vh"
  `include "akb_hash.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ENTRIES = AKB_LOOP_ENTRIES;
  localparam integer ID_W = AKB_LOOP_ID_W;
  localparam integer SET_W = AKB_LOOP_SET_W;
  localparam integer WAYS = AKB_LOOP_WAYS;
  localparam integer WAY_W = ID_W - SET_W;
  localparam integer TAG_W = AKB_LOOP_TAG_W;
  localparam integer CNT_W = AKB_LOOP_CNT_W;
  localparam integer CONF_W = AKB_LOOP_CONF_W;
  localparam [CONF_W-1:0] CONF_MAX = {CONF_W{1'b1}};

  // ===========================================================================
  // Table
  // ===========================================================================

  wire [        ENTRIES-1:0] loop_valid;
  wire [  ENTRIES*TAG_W-1:0] loop_tag;
  wire [        ENTRIES-1:0] loop_dir;
  wire [  ENTRIES*CNT_W-1:0] loop_trip;
  wire [ ENTRIES*CONF_W-1:0] loop_conf;

  // ===========================================================================
  // P1 set and tag of the usable conditional slots
  // ===========================================================================

  wire [      AKB_KEY_W-1:0] loop_key_p1 = pipe_hart_p1 ? ctl_key1 : ctl_key0;
  wire [      AKB_OFF_W-1:0] loop_start_p1 = pipe_pc_p1[AKB_OFF_W-1:0];
  wire                       loop_level = (ctl_level == AKB_LVL_LOOP);
  wire                       loop_block_p1 = pipe_valid_p1 & ~pipe_blank_p1 & loop_level;
  wire [       AKB_PC_W-1:0] loop_s0_pc_p1 = {pipe_pc_p1[AKB_PC_W-1:AKB_OFF_W], btb_s0_off_p1};
  wire [       AKB_PC_W-1:0] loop_s1_pc_p1 = {pipe_pc_p1[AKB_PC_W-1:AKB_OFF_W], btb_s1_off_p1};
  wire [      AKB_SLOTS-1:0] loop_look_p1;
  wire [AKB_SLOTS*SET_W-1:0] loop_set_p1;
  wire [AKB_SLOTS*TAG_W-1:0] loop_tag_p1;

  assign loop_look_p1[0] = loop_block_p1 & btb_s0_valid_p1 & (btb_s0_off_p1 >= loop_start_p1);
  assign loop_look_p1[1] = loop_block_p1 & (btb_s1_type_p1 == AKB_BR_COND) &
                           (btb_s1_off_p1 >= loop_start_p1);

  assign loop_set_p1 = {
    akb_loop_set(loop_s1_pc_p1, loop_key_p1, pipe_hart_p1),
    akb_loop_set(loop_s0_pc_p1, loop_key_p1, pipe_hart_p1)
  };
  assign loop_tag_p1 = {
    akb_loop_tag(loop_s1_pc_p1, loop_key_p1, pipe_hart_p1),
    akb_loop_tag(loop_s0_pc_p1, loop_key_p1, pipe_hart_p1)
  };

  reg [      AKB_SLOTS-1:0] loop_look_p2;
  reg [AKB_SLOTS*SET_W-1:0] loop_set_p2;
  reg [AKB_SLOTS*TAG_W-1:0] loop_tag_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_look_p2 <= {AKB_SLOTS{1'b0}};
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

  wire [      AKB_SLOTS-1:0] loop_hit_p2;
  wire [ AKB_SLOTS*ID_W-1:0] loop_id_p2;
  wire [      AKB_SLOTS-1:0] loop_dir_p2;
  wire [AKB_SLOTS*CNT_W-1:0] loop_trip_p2;
  wire [      AKB_SLOTS-1:0] loop_sure_p2;

  genvar slot;
  genvar way;

  generate
    for (slot = 0; slot < AKB_SLOTS; slot = slot + 1) begin : g_look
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

      assign loop_hit_p2[slot] = loop_look_p2[slot] & (|loop_match);
      assign loop_id_p2[slot*ID_W+:ID_W] = loop_hit_p2[slot] ? {loop_set, loop_way} : {ID_W{1'b0}};
      assign loop_dir_p2[slot] = loop_look_p2[slot] & loop_dir_sel;
      assign loop_trip_p2[slot*CNT_W+:CNT_W] = {CNT_W{loop_look_p2[slot]}} & loop_trip_sel;
      assign loop_sure_p2[slot] = loop_look_p2[slot] & loop_sure_sel;
    end
  endgenerate

  reg [      AKB_SLOTS-1:0] loop_hit_p3_q;
  reg [ AKB_SLOTS*ID_W-1:0] loop_id_p3_q;
  reg [      AKB_SLOTS-1:0] loop_dir_p3_q;
  reg [AKB_SLOTS*CNT_W-1:0] loop_trip_p3;
  reg [      AKB_SLOTS-1:0] loop_sure_p3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_hit_p3_q <= {AKB_SLOTS{1'b0}};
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
    for (slot = 0; slot < AKB_SLOTS; slot = slot + 1) begin : g_pred
      wire loop_exit = (hist_loop_cnt_p3[slot*CNT_W+:CNT_W] == loop_trip_p3[slot*CNT_W+:CNT_W]);

      assign loop_pred_p3[slot] = loop_hit_p3_q[slot] & (loop_dir_p3_q[slot] ^ loop_exit);
      assign loop_use_p3[slot]  = loop_hit_p3_q[slot] & loop_sure_p3[slot] & loop_level;
    end
  endgenerate

  assign loop_hit_p3 = loop_hit_p3_q;
  assign loop_id_p3  = loop_id_p3_q;
  assign loop_dir_p3 = loop_dir_p3_q;

  // ===========================================================================
  // Training, slot 0
  // ===========================================================================

  wire [AKB_KEY_W-1:0] loop_key_tr = trn_loop_hart ? ctl_key1 : ctl_key0;

  wire [ AKB_PC_W-1:0] loop_s0_pc_tr = trn_loop_pc[AKB_PC_W-1:0];
  wire [    TAG_W-1:0] loop_s0_tag_tr = akb_loop_tag(loop_s0_pc_tr, loop_key_tr, trn_loop_hart);
  wire [    SET_W-1:0] loop_s0_set_tr = akb_loop_set(loop_s0_pc_tr, loop_key_tr, trn_loop_hart);
  wire [     ID_W-1:0] loop_s0_id_tr = trn_loop_id[ID_W-1:0];
  wire [    CNT_W-1:0] loop_s0_cnt_tr = trn_loop_cnt[CNT_W-1:0];
  wire                 loop_s0_taken_tr = trn_loop_taken[0];
  wire                 loop_s0_on_tr = trn_loop_valid & trn_loop_slot_valid[0];

  // Recorded entry as it stands
  wire                 loop_s0_valid_tr = loop_valid[loop_s0_id_tr];
  wire [    TAG_W-1:0] loop_s0_etag_tr = loop_tag[loop_s0_id_tr*TAG_W+:TAG_W];
  wire                 loop_s0_dir_tr = loop_dir[loop_s0_id_tr];
  wire [    CNT_W-1:0] loop_s0_trip_tr = loop_trip[loop_s0_id_tr*CNT_W+:CNT_W];
  wire [   CONF_W-1:0] loop_s0_conf_tr = loop_conf[loop_s0_id_tr*CONF_W+:CONF_W];

  // Ways of the allocation set as they stand
  wire [     WAYS-1:0] loop_s0_free_tr;
  wire [     WAYS-1:0] loop_s0_weak_tr;

  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_s0_way
      localparam [WAY_W-1:0] WAY_ID = way;
      wire [ID_W-1:0] loop_entry = {loop_s0_set_tr, WAY_ID};

      assign loop_s0_free_tr[way] = ~loop_valid[loop_entry];
      assign loop_s0_weak_tr[way] = (loop_conf[loop_entry*CONF_W+:CONF_W] == {CONF_W{1'b0}});
    end
  endgenerate

  wire              loop_s0_we_tr;
  wire [ WAY_W-1:0] loop_s0_way_tr;
  wire              loop_s0_wdir_tr;
  wire [ CNT_W-1:0] loop_s0_wtrip_tr;
  wire [CONF_W-1:0] loop_s0_wconf_tr;
  wire              loop_s0_new_tr;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  ID_W-1:0] loop_s0_wid_tr;
  /* verilator lint_on UNUSEDSIGNAL */

  akb_loop_rule u_rule_s0 (
      .loop_on         (loop_s0_on_tr),
      .loop_hit        (trn_loop_hit[0]),
      .loop_alloc      (trn_loop_alloc[0]),
      .loop_taken      (loop_s0_taken_tr),
      .loop_cnt        (loop_s0_cnt_tr),
      .loop_tag        (loop_s0_tag_tr),
      .loop_set        (loop_s0_set_tr),
      .loop_id         (loop_s0_id_tr),
      .loop_entry_valid(loop_s0_valid_tr),
      .loop_entry_tag  (loop_s0_etag_tr),
      .loop_entry_dir  (loop_s0_dir_tr),
      .loop_entry_trip (loop_s0_trip_tr),
      .loop_entry_conf (loop_s0_conf_tr),
      .loop_way_free   (loop_s0_free_tr),
      .loop_way_weak   (loop_s0_weak_tr),
      .loop_we         (loop_s0_we_tr),
      .loop_new        (loop_s0_new_tr),
      .loop_wid        (loop_s0_wid_tr),
      .loop_way        (loop_s0_way_tr),
      .loop_wdir       (loop_s0_wdir_tr),
      .loop_wtrip      (loop_s0_wtrip_tr),
      .loop_wconf      (loop_s0_wconf_tr)
  );

  // ===========================================================================
  // Training, slot 1 on the table after slot 0
  // ===========================================================================
  // Slot 0 updates its recorded entry, allocates a way or writes nothing.
  // Slot 1 is worked out on each of the three tables beside slot 0, and the
  // outcome of slot 0 picks one at the end. Chained, the two rules missed
  // the clock behind the late training inputs.

  wire [AKB_PC_W-1:0] loop_s1_pc_tr = trn_loop_pc[2*AKB_PC_W-1:AKB_PC_W];
  wire [TAG_W-1:0] loop_s1_tag_tr = akb_loop_tag(loop_s1_pc_tr, loop_key_tr, trn_loop_hart);
  wire [SET_W-1:0] loop_s1_set_tr = akb_loop_set(loop_s1_pc_tr, loop_key_tr, trn_loop_hart);
  wire [ID_W-1:0] loop_s1_id_tr = trn_loop_id[2*ID_W-1:ID_W];
  wire [CNT_W-1:0] loop_s1_cnt_tr = trn_loop_cnt[2*CNT_W-1:CNT_W];
  wire loop_s1_taken_tr = trn_loop_taken[1];
  wire loop_s1_on_tr = trn_loop_valid & trn_loop_slot_valid[1];

  // Outcome of slot 0
  wire loop_s0_update_tr = loop_s0_we_tr & ~loop_s0_new_tr;
  wire [ID_W-1:0] loop_s0_aid_tr = {loop_s0_set_tr, loop_s0_way_tr};
  wire [2:0] loop_s1_case_tr = {loop_s0_new_tr, loop_s0_update_tr, ~loop_s0_we_tr};

  // Recorded entry as it stands, after a slot 0 update, after a slot 0 allocation
  wire loop_s1_upd_byp_tr = (loop_s0_id_tr == loop_s1_id_tr);
  wire loop_s1_alc_byp_tr = (loop_s0_aid_tr == loop_s1_id_tr);
  wire loop_s1_valid_tr = loop_valid[loop_s1_id_tr];
  wire [TAG_W-1:0] loop_s1_etag_tr = loop_tag[loop_s1_id_tr*TAG_W+:TAG_W];
  wire loop_s1_dir_tr = loop_dir[loop_s1_id_tr];
  wire [CNT_W-1:0] loop_s1_trip_tr = loop_trip[loop_s1_id_tr*CNT_W+:CNT_W];
  wire [CONF_W-1:0] loop_s1_conf_tr = loop_conf[loop_s1_id_tr*CONF_W+:CONF_W];

  wire [3*TAG_W-1:0] loop_s1_case_etag_tr = {
    loop_s1_alc_byp_tr ? loop_s0_tag_tr : loop_s1_etag_tr,
    loop_s1_upd_byp_tr ? loop_s0_tag_tr : loop_s1_etag_tr,
    loop_s1_etag_tr
  };
  wire [2:0] loop_s1_case_valid_tr = {
    loop_s1_alc_byp_tr | loop_s1_valid_tr, loop_s1_upd_byp_tr | loop_s1_valid_tr, loop_s1_valid_tr
  };
  wire [2:0] loop_s1_case_dir_tr = {
    loop_s1_alc_byp_tr ? ~loop_s0_taken_tr : loop_s1_dir_tr,
    loop_s1_upd_byp_tr ? loop_s0_wdir_tr : loop_s1_dir_tr,
    loop_s1_dir_tr
  };
  wire [3*CNT_W-1:0] loop_s1_case_trip_tr = {
    loop_s1_alc_byp_tr ? {CNT_W{1'b0}} : loop_s1_trip_tr,
    loop_s1_upd_byp_tr ? loop_s0_wtrip_tr : loop_s1_trip_tr,
    loop_s1_trip_tr
  };
  wire [3*CONF_W-1:0] loop_s1_case_conf_tr = {
    loop_s1_alc_byp_tr ? {CONF_W{1'b0}} : loop_s1_conf_tr,
    loop_s1_upd_byp_tr ? loop_s0_wconf_tr : loop_s1_conf_tr,
    loop_s1_conf_tr
  };

  // Ways of the allocation set in each case. A way that slot 0 allocated is
  // taken out, or two allocations in one set would land on the same way.
  wire [3*WAYS-1:0] loop_s1_case_free_tr;
  wire [3*WAYS-1:0] loop_s1_case_weak_tr;
  wire              loop_s0_wweak_tr = (loop_s0_wconf_tr == {CONF_W{1'b0}});

  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_s1_way
      localparam [WAY_W-1:0] WAY_ID = way;
      wire [ID_W-1:0] loop_entry = {loop_s1_set_tr, WAY_ID};
      wire loop_free = ~loop_valid[loop_entry];
      wire loop_weak = (loop_conf[loop_entry*CONF_W+:CONF_W] == {CONF_W{1'b0}});
      wire loop_upd_byp = (loop_s0_id_tr == loop_entry);
      wire loop_alc_byp = (loop_s0_aid_tr == loop_entry);

      assign loop_s1_case_free_tr[way]        = loop_free;
      assign loop_s1_case_weak_tr[way]        = loop_weak;
      assign loop_s1_case_free_tr[WAYS+way]   = ~loop_upd_byp & loop_free;
      assign loop_s1_case_weak_tr[WAYS+way]   = loop_upd_byp ? loop_s0_wweak_tr : loop_weak;
      assign loop_s1_case_free_tr[2*WAYS+way] = ~loop_alc_byp & loop_free;
      assign loop_s1_case_weak_tr[2*WAYS+way] = ~loop_alc_byp & loop_weak;
    end
  endgenerate

  // Rule of slot 1 in each case
  wire [         2:0] loop_s1_case_we_tr;
  wire [         2:0] loop_s1_case_new_tr;
  wire [  3*ID_W-1:0] loop_s1_case_wid_tr;
  wire [ 3*WAY_W-1:0] loop_s1_case_way_tr;
  wire [         2:0] loop_s1_case_wdir_tr;
  wire [ 3*CNT_W-1:0] loop_s1_case_wtrip_tr;
  wire [3*CONF_W-1:0] loop_s1_case_wconf_tr;

  genvar case_idx;

  generate
    for (case_idx = 0; case_idx < 3; case_idx = case_idx + 1) begin : g_s1_case
      akb_loop_rule u_rule_s1 (
          .loop_on         (loop_s1_on_tr),
          .loop_hit        (trn_loop_hit[1]),
          .loop_alloc      (trn_loop_alloc[1]),
          .loop_taken      (loop_s1_taken_tr),
          .loop_cnt        (loop_s1_cnt_tr),
          .loop_tag        (loop_s1_tag_tr),
          .loop_set        (loop_s1_set_tr),
          .loop_id         (loop_s1_id_tr),
          .loop_entry_valid(loop_s1_case_valid_tr[case_idx]),
          .loop_entry_tag  (loop_s1_case_etag_tr[case_idx*TAG_W+:TAG_W]),
          .loop_entry_dir  (loop_s1_case_dir_tr[case_idx]),
          .loop_entry_trip (loop_s1_case_trip_tr[case_idx*CNT_W+:CNT_W]),
          .loop_entry_conf (loop_s1_case_conf_tr[case_idx*CONF_W+:CONF_W]),
          .loop_way_free   (loop_s1_case_free_tr[case_idx*WAYS+:WAYS]),
          .loop_way_weak   (loop_s1_case_weak_tr[case_idx*WAYS+:WAYS]),
          .loop_we         (loop_s1_case_we_tr[case_idx]),
          .loop_new        (loop_s1_case_new_tr[case_idx]),
          .loop_wid        (loop_s1_case_wid_tr[case_idx*ID_W+:ID_W]),
          .loop_way        (loop_s1_case_way_tr[case_idx*WAY_W+:WAY_W]),
          .loop_wdir       (loop_s1_case_wdir_tr[case_idx]),
          .loop_wtrip      (loop_s1_case_wtrip_tr[case_idx*CNT_W+:CNT_W]),
          .loop_wconf      (loop_s1_case_wconf_tr[case_idx*CONF_W+:CONF_W])
      );
    end
  endgenerate

  // Pick by the outcome of slot 0
  wire              loop_s1_we_tr;
  wire [ WAY_W-1:0] loop_s1_way_tr;
  wire              loop_s1_wdir_tr;
  wire [ CNT_W-1:0] loop_s1_wtrip_tr;
  wire [CONF_W-1:0] loop_s1_wconf_tr;
  wire              loop_s1_new_tr;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  ID_W-1:0] loop_s1_wid_tr;
  /* verilator lint_on UNUSEDSIGNAL */

  assign loop_s1_we_tr    = |(loop_s1_case_tr & loop_s1_case_we_tr);
  assign loop_s1_new_tr   = |(loop_s1_case_tr & loop_s1_case_new_tr);
  assign loop_s1_wdir_tr  = |(loop_s1_case_tr & loop_s1_case_wdir_tr);
  assign loop_s1_wid_tr   = ({ID_W{loop_s1_case_tr[0]}} & loop_s1_case_wid_tr[0+:ID_W]) |
                            ({ID_W{loop_s1_case_tr[1]}} & loop_s1_case_wid_tr[ID_W+:ID_W]) |
                            ({ID_W{loop_s1_case_tr[2]}} & loop_s1_case_wid_tr[2*ID_W+:ID_W]);
  assign loop_s1_way_tr   = ({WAY_W{loop_s1_case_tr[0]}} & loop_s1_case_way_tr[0+:WAY_W]) |
                            ({WAY_W{loop_s1_case_tr[1]}} & loop_s1_case_way_tr[WAY_W+:WAY_W]) |
                            ({WAY_W{loop_s1_case_tr[2]}} & loop_s1_case_way_tr[2*WAY_W+:WAY_W]);
  assign loop_s1_wtrip_tr = ({CNT_W{loop_s1_case_tr[0]}} & loop_s1_case_wtrip_tr[0+:CNT_W]) |
                            ({CNT_W{loop_s1_case_tr[1]}} & loop_s1_case_wtrip_tr[CNT_W+:CNT_W]) |
                            ({CNT_W{loop_s1_case_tr[2]}} & loop_s1_case_wtrip_tr[2*CNT_W+:CNT_W]);
  assign loop_s1_wconf_tr = ({CONF_W{loop_s1_case_tr[0]}} & loop_s1_case_wconf_tr[0+:CONF_W]) |
                            ({CONF_W{loop_s1_case_tr[1]}} & loop_s1_case_wconf_tr[CONF_W+:CONF_W]) |
                            ({CONF_W{loop_s1_case_tr[2]}} & loop_s1_case_wconf_tr[2*CONF_W+:CONF_W]);

  // ===========================================================================
  // Table update
  // ===========================================================================
  // Slot 1 was computed from slot 0's result, so it wins when both name one
  // entry. Reset and the whole sweep clear every field, which leaves the same
  // table as a clear at the start because no job runs during a sweep. Entry
  // selects compare the recorded id, or the set and way of an allocation,
  // beside the rules, so that only the outcome of each slot comes late.
  wire loop_s1_update_tr = loop_s1_we_tr & ~loop_s1_new_tr;

  genvar entry;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      localparam [ID_W-1:0] ENTRY_ID = entry;
      localparam [SET_W-1:0] ENTRY_SET = ENTRY_ID[ID_W-1:WAY_W];
      localparam [WAY_W-1:0] ENTRY_WAY = ENTRY_ID[WAY_W-1:0];

      wire              loop_s0_sel = (loop_s0_update_tr & (loop_s0_id_tr == ENTRY_ID)) |
                                      (loop_s0_new_tr & (loop_s0_set_tr == ENTRY_SET) &
                                       (loop_s0_way_tr == ENTRY_WAY));
      wire              loop_s1_sel = (loop_s1_update_tr & (loop_s1_id_tr == ENTRY_ID)) |
                                      (loop_s1_new_tr & (loop_s1_set_tr == ENTRY_SET) &
                                       (loop_s1_way_tr == ENTRY_WAY));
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
        end else if (loop_s1_sel) begin
          loop_valid_q <= 1'b1;
          loop_tag_q   <= loop_s1_tag_tr;
          loop_dir_q   <= loop_s1_wdir_tr;
          loop_trip_q  <= loop_s1_wtrip_tr;
          loop_conf_q  <= loop_s1_wconf_tr;
        end else if (loop_s0_sel) begin
          loop_valid_q <= 1'b1;
          loop_tag_q   <= loop_s0_tag_tr;
          loop_dir_q   <= loop_s0_wdir_tr;
          loop_trip_q  <= loop_s0_wtrip_tr;
          loop_conf_q  <= loop_s0_wconf_tr;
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
