// =============================================================================
// akb_loop_chk.sv
// Bound checker for the loop predictor
// =============================================================================

module akb_loop_chk (
    input logic         clk,
    input logic         clk_tables,
    input logic         rst_n,
    input logic [  1:0] ctl_level,
    input logic [ 31:0] ctl_key0,
    input logic [ 31:0] ctl_key1,
    input logic         ctl_sweep,
    input logic         trn_loop_valid,
    input logic         trn_loop_hart,
    input logic [  3:0] trn_loop_slot_valid,
    input logic [187:0] trn_loop_pc,
    input logic [  3:0] trn_loop_taken,
    input logic [  3:0] trn_loop_hit,
    input logic [ 23:0] trn_loop_id,
    input logic [255:0] trn_loop_hot,
    input logic [ 39:0] trn_loop_cnt,
    input logic [  3:0] trn_loop_alloc,
    input logic [  3:0] loop_sv_tr,
    input logic [  3:0] loop_taken_tr,
    input logic [  3:0] loop_hit_tr,
    input logic [  3:0] loop_alloc_tr,
    input logic [ 23:0] loop_id_tr,
    input logic [ 39:0] loop_cnt_tr,
    input logic [255:0] loop_hot_tr,
    input logic [255:0] loop_hot_tag_tr,
    input logic [255:0] loop_hot_trip_tr,
    input logic [ 15:0] loop_set_tr,
    input logic [ 39:0] loop_tag_tr,
    input logic [  3:0] loop_look_p2,
    input logic [  3:0] loop_match_p2,
    input logic [ 23:0] loop_entry_p2,
    input logic [  3:0] loop_older_inc_p3,
    input logic [  3:0] loop_older_zero_p3,
    input logic [  1:0] pipe_cmt_valid,
    input logic [683:0] pipe_cmt_entry,
    input logic [ 15:0] loop_set_p2,
    input logic [ 39:0] loop_tag_p2,
    input logic [  3:0] loop_dir_sel_p2,
    input logic [ 39:0] loop_trip_sel_p2,
    input logic [  3:0] loop_sure_sel_p2,
    input logic [ 63:0] loop_valid,
    input logic [639:0] loop_tag,
    input logic [ 63:0] loop_dir,
    input logic [639:0] loop_trip,
    input logic [127:0] loop_conf,
    input logic [  3:0] loop_we_tr,
    input logic [  3:0] loop_new_tr,
    input logic [ 23:0] loop_wid_tr,
    input logic [  3:0] loop_wdir_tr,
    input logic [ 39:0] loop_wtrip_tr,
    input logic [  7:0] loop_wconf_tr,
    input logic [  3:0] loop_pend_we_tr,
    input logic [  3:0] loop_pend_new_tr,
    input logic [ 23:0] loop_pend_id_tr,
    input logic [ 39:0] loop_pend_tag_tr,
    input logic [  3:0] loop_pend_dir_tr,
    input logic [ 39:0] loop_pend_trip_tr,
    input logic [  7:0] loop_pend_conf_tr,
    input logic [ 15:0] loop_pend_at_tr,
    input logic [ 63:0] loop_pend_way_tr,
    input logic [ 63:0] loop_pend_look_p2,
    input logic [  3:0] loop_base_valid_tr,
    input logic [  3:0] loop_base_same_tr,
    input logic [  3:0] loop_base_dir_tr,
    input logic [ 39:0] loop_base_trip_tr,
    input logic [  7:0] loop_base_conf_tr,
    input logic [  3:0] loop_base_eq_tr,
    input logic [  3:0] loop_base_ge_tr,
    input logic [ 15:0] loop_base_free_tr,
    input logic [ 15:0] loop_base_weak_tr,
    input logic [  3:0] loop_hit_p3,
    input logic [ 23:0] loop_id_p3,
    input logic [  3:0] loop_dir_p3,
    input logic [  3:0] loop_use_p3,
    input logic [  3:0] loop_pred_p3
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "akb_defs.vh"
  `include "akb_hash.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  default clocking chk_cb @(posedge clk);
  endclocking

  // Reset enters the checker as a sampled disable as well as an async reset
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Invalid entries keep trip count and confidence at zero
  logic chk_clean;

  always_comb begin
    chk_clean = 1'b1;
    for (int entry = 0; entry < AKB_LOOP_ENTRIES; entry++) begin
      if (!loop_valid[entry] && ((loop_trip[entry*AKB_LOOP_CNT_W+:AKB_LOOP_CNT_W] != '0) ||
                                 (loop_conf[entry*AKB_LOOP_CONF_W+:AKB_LOOP_CONF_W] != '0))) begin
        chk_clean = 1'b0;
      end
    end
  end

  // Lookups of the pair that an earlier slot hit on the same entry
  logic [3:0] chk_seen_p2;

  always_comb begin
    for (int slot = 0; slot < 4; slot++) begin
      chk_seen_p2[slot] = 1'b0;
      for (int prior = 0; prior < slot; prior++) begin
        if (loop_match_p2[prior] && loop_entry_p2[6*prior+:6] == loop_entry_p2[6*slot+:6]) begin
          chk_seen_p2[slot] = 1'b1;
        end
      end
    end
  end

  // Recorded loop hits on the commit bus
  logic [ 3:0] chk_cmt_lhit;
  logic [23:0] chk_cmt_lid;

  always_comb begin
    for (int slot = 0; slot < 4; slot++) begin
      int base;
      base = (slot / 2) * AKB_CE_W + AKB_CE_SLOT_LSB + (slot % 2) * AKB_CS_W;
      chk_cmt_lhit[slot] = pipe_cmt_entry[base+AKB_CS_VALID_BIT]
                         & pipe_cmt_entry[base+AKB_CS_LHIT_BIT];
      chk_cmt_lid[6*slot+:6] = pipe_cmt_entry[base+AKB_CS_LID_LSB+:6];
    end
  end

  // ---------------------------------------------------------------------------
  // Training inputs
  // ---------------------------------------------------------------------------

  ap_train_sweep :
  assert property (ctl_sweep |-> !trn_loop_valid)
  else $error("loop training during the sweep");

  for (genvar slot = 0; slot < 4; slot++) begin : g_hot
    ap_train_hot :
    assert property (trn_loop_valid && trn_loop_slot_valid[slot] |->
                     trn_loop_hot[64*slot+:64] == 64'd1 << trn_loop_id[6*slot+:6])
    else $error("slot %0d one-hot id differs from its id", slot);
  end

  // The unit's own copy of the oldest job matches the fields of akb_train,
  // and its hashes, taken with the key of the cycle before, match the key of
  // every commit
  ap_train_copy :
  assert property ((loop_sv_tr & {4{trn_loop_valid}}) == trn_loop_slot_valid
                   && loop_taken_tr == trn_loop_taken && loop_hit_tr == trn_loop_hit
                   && loop_alloc_tr == trn_loop_alloc && loop_id_tr == trn_loop_id
                   && loop_cnt_tr == trn_loop_cnt && loop_hot_tr == trn_loop_hot
                   && loop_hot_tag_tr == trn_loop_hot && loop_hot_trip_tr == trn_loop_hot)
  else $error("own copy of the oldest job differs from the training unit's");

  ap_train_key :
  assert property (trn_loop_valid |-> $stable(ctl_key0) && $stable(ctl_key1))
  else $error("key changed in the cycle of a loop commit");

  for (genvar slot = 0; slot < 4; slot++) begin : g_hash
    logic [31:0] chk_key;
    assign chk_key = trn_loop_hart ? ctl_key1 : ctl_key0;

    ap_train_hash :
    assert property (trn_loop_valid |->
        loop_set_tr[4*slot+:4] == akb_loop_set(trn_loop_pc[47*slot+:47], chk_key, trn_loop_hart)
        && loop_tag_tr[10*slot+:10] == akb_loop_tag(trn_loop_pc[47*slot+:47], chk_key, trn_loop_hart))
    else $error("slot %0d loop set or tag differs from the hash of its PC", slot);
  end

  ap_train_level :
  assert property (trn_loop_valid && (|trn_loop_slot_valid) |-> ctl_level == AKB_LVL_LOOP)
  else $error("loop training while the table clock is gated");

  // ---------------------------------------------------------------------------
  // Table writes
  // ---------------------------------------------------------------------------

  for (genvar first = 0; first < 4; first++) begin : g_first
    for (genvar later = first + 1; later < 4; later++) begin : g_later
      ap_alloc_ways :
      assert property (loop_new_tr[first] && loop_new_tr[later] |->
                       loop_wid_tr[6*first+:6] != loop_wid_tr[6*later+:6])
      else $error("slots %0d and %0d allocated one way", first, later);
    end
  end

  ap_write_train :
  assert property ((|loop_we_tr) |-> trn_loop_valid)
  else $error("table write outside a commit");

  ap_new_writes :
  assert property ((loop_new_tr & ~loop_we_tr) == 4'd0)
  else $error("allocation without a write");

  ap_table_clean :
  assert property (chk_clean)
  else $error("invalid entry with a trip count or confidence");

  ap_sweep_clear :
  assert property (@(posedge clk_tables) ctl_sweep |=> loop_valid == '0)
  else $error("sweep left a valid entry");

  // ---------------------------------------------------------------------------
  // Pending write
  // ---------------------------------------------------------------------------

  localparam int ENTRIES = AKB_LOOP_ENTRIES;
  localparam int TAG_W = AKB_LOOP_TAG_W;
  localparam int CNT_W = AKB_LOOP_CNT_W;
  localparam int CONF_W = AKB_LOOP_CONF_W;
  localparam int ID_W = AKB_LOOP_ID_W;
  localparam int SET_W = AKB_LOOP_SET_W;
  localparam int WAYS = AKB_LOOP_WAYS;
  localparam int WAY_W = ID_W - SET_W;

  // Shadow table written at the commit, as the table was before the write
  // moved to the cycle after it
  logic [       ENTRIES-1:0] chk_shadow_valid;
  logic [ ENTRIES*TAG_W-1:0] chk_shadow_tag;
  logic [       ENTRIES-1:0] chk_shadow_dir;
  logic [ ENTRIES*CNT_W-1:0] chk_shadow_trip;
  logic [ENTRIES*CONF_W-1:0] chk_shadow_conf;

  always_ff @(posedge clk_tables or negedge rst_n) begin
    if (!rst_n) begin
      chk_shadow_valid <= '0;
      chk_shadow_tag   <= '0;
      chk_shadow_dir   <= '0;
      chk_shadow_trip  <= '0;
      chk_shadow_conf  <= '0;
    end else if (ctl_sweep) begin
      chk_shadow_valid <= '0;
      chk_shadow_tag   <= '0;
      chk_shadow_dir   <= '0;
      chk_shadow_trip  <= '0;
      chk_shadow_conf  <= '0;
    end else begin
      for (int slot = 0; slot < 4; slot++) begin
        if (loop_we_tr[slot]) begin
          int id;
          id = int'(loop_wid_tr[ID_W*slot+:ID_W]);
          chk_shadow_valid[id] <= 1'b1;
          if (loop_new_tr[slot]) chk_shadow_tag[id*TAG_W+:TAG_W] <= loop_tag_tr[TAG_W*slot+:TAG_W];
          chk_shadow_dir[id] <= loop_wdir_tr[slot];
          chk_shadow_trip[id*CNT_W+:CNT_W] <= loop_wtrip_tr[CNT_W*slot+:CNT_W];
          chk_shadow_conf[id*CONF_W+:CONF_W] <= loop_wconf_tr[CONF_W*slot+:CONF_W];
        end
      end
    end
  end

  // Table flops with the pending write applied in slot order
  logic [       ENTRIES-1:0] chk_view_valid;
  logic [ ENTRIES*TAG_W-1:0] chk_view_tag;
  logic [       ENTRIES-1:0] chk_view_dir;
  logic [ ENTRIES*CNT_W-1:0] chk_view_trip;
  logic [ENTRIES*CONF_W-1:0] chk_view_conf;
  int                        chk_view_diff;

  always_comb begin
    chk_view_valid = loop_valid;
    chk_view_tag   = loop_tag;
    chk_view_dir   = loop_dir;
    chk_view_trip  = loop_trip;
    chk_view_conf  = loop_conf;
    for (int slot = 0; slot < 4; slot++) begin
      if (loop_pend_we_tr[slot]) begin
        int id;
        id = int'(loop_pend_id_tr[ID_W*slot+:ID_W]);
        chk_view_valid[id] = 1'b1;
        if (loop_pend_new_tr[slot])
          chk_view_tag[id*TAG_W+:TAG_W] = loop_pend_tag_tr[TAG_W*slot+:TAG_W];
        chk_view_dir[id] = loop_pend_dir_tr[slot];
        chk_view_trip[id*CNT_W+:CNT_W] = loop_pend_trip_tr[CNT_W*slot+:CNT_W];
        chk_view_conf[id*CONF_W+:CONF_W] = loop_pend_conf_tr[CONF_W*slot+:CONF_W];
      end
    end
    chk_view_diff = -1;
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      if (chk_view_valid[entry] != chk_shadow_valid[entry]
          || chk_view_tag[entry*TAG_W+:TAG_W] != chk_shadow_tag[entry*TAG_W+:TAG_W]
          || chk_view_dir[entry] != chk_shadow_dir[entry]
          || chk_view_trip[entry*CNT_W+:CNT_W] != chk_shadow_trip[entry*CNT_W+:CNT_W]
          || chk_view_conf[entry*CONF_W+:CONF_W] != chk_shadow_conf[entry*CONF_W+:CONF_W]) begin
        chk_view_diff = entry;
      end
    end
  end

  ap_view_table :
  assert property (chk_view_diff < 0)
  else
    $error("entry %0d: table under the pending write differs from the shadow table", chk_view_diff);

  ap_sweep_pend :
  assert property (@(posedge clk_tables) ctl_sweep |=> loop_pend_we_tr == '0)
  else $error("sweep left a pending write");

  // The reader flags are worked out for a table clock cycle
  ap_pend_clock :
  assert property ((|loop_pend_we_tr) |-> ctl_level == AKB_LVL_LOOP || ctl_sweep)
  else $error("pending loop write in a cycle without the table clock");

  // Reader flags against the pending ids and the readers' own registers
  for (genvar reader = 0; reader < 4; reader++) begin : g_flags
    logic [ 3:0] chk_at;
    logic [15:0] chk_way;
    logic [15:0] chk_look;

    always_comb begin
      for (int slot = 0; slot < 4; slot++) begin
        logic [ID_W-1:0] id;
        id = loop_pend_id_tr[ID_W*slot+:ID_W];
        chk_at[slot] = loop_pend_we_tr[slot] && id == loop_id_tr[ID_W*reader+:ID_W];
        for (int way = 0; way < WAYS; way++) begin
          chk_way[way*4+slot] = loop_pend_we_tr[slot]
              && id == {loop_set_tr[SET_W*reader+:SET_W], WAY_W'(way)};
          chk_look[way*4+slot] = loop_pend_we_tr[slot]
              && id == {loop_set_p2[SET_W*reader+:SET_W], WAY_W'(way)};
        end
      end
    end

    ap_pend_train_flags :
    assert property (trn_loop_valid |-> loop_pend_at_tr[4*reader+:4] == chk_at
                     && loop_pend_way_tr[16*reader+:16] == chk_way)
    else $error("slot %0d: pending write flags of the training job differ from its ids", reader);

    ap_pend_look_flags :
    assert property (!$isunknown(loop_set_p2[SET_W*reader+:SET_W])
                     |-> loop_pend_look_p2[16*reader+:16] == chk_look)
    else $error("slot %0d: pending write flags of the P2 set differ from its ids", reader);
  end

  // P2 lookup of each slot on the shadow table
  logic [ 3:0] chk_look_hit;
  logic [23:0] chk_look_entry;
  logic [ 3:0] chk_look_dir;
  logic [39:0] chk_look_trip;
  logic [ 3:0] chk_look_sure;

  always_comb begin
    for (int slot = 0; slot < 4; slot++) begin
      logic [SET_W-1:0] set;
      set = loop_set_p2[SET_W*slot+:SET_W];
      chk_look_hit[slot] = 1'b0;
      chk_look_entry[ID_W*slot+:ID_W] = {set, {WAY_W{1'b0}}};
      chk_look_dir[slot] = 1'b0;
      chk_look_trip[CNT_W*slot+:CNT_W] = '0;
      chk_look_sure[slot] = 1'b0;
      for (int way = WAYS - 1; way >= 0; way--) begin
        int id;
        id = int'(set) * WAYS + way;
        if (chk_shadow_valid[id]
            && chk_shadow_tag[id*TAG_W+:TAG_W] == loop_tag_p2[TAG_W*slot+:TAG_W]) begin
          chk_look_hit[slot] = 1'b1;
          chk_look_entry[ID_W*slot+:ID_W] = ID_W'(id);
          chk_look_dir[slot] = chk_shadow_dir[id];
          chk_look_trip[CNT_W*slot+:CNT_W] = chk_shadow_trip[id*CNT_W+:CNT_W];
          chk_look_sure[slot] = chk_shadow_conf[id*CONF_W+:CONF_W] == '1
                              && chk_shadow_trip[id*CNT_W+:CNT_W] != '0;
        end
      end
    end
  end

  // The set and tag registers load with the first lookup, without reset
  for (genvar slot = 0; slot < 4; slot++) begin : g_look_view
    ap_look_view :
    assert property (!$isunknown({loop_set_p2[SET_W*slot+:SET_W], loop_tag_p2[TAG_W*slot+:TAG_W]})
                     |-> loop_match_p2[slot] == (loop_look_p2[slot] && chk_look_hit[slot])
                     && loop_entry_p2[ID_W*slot+:ID_W] == chk_look_entry[ID_W*slot+:ID_W]
                     && loop_dir_sel_p2[slot] == chk_look_dir[slot]
                     && loop_trip_sel_p2[CNT_W*slot+:CNT_W] == chk_look_trip[CNT_W*slot+:CNT_W]
                     && loop_sure_sel_p2[slot] == chk_look_sure[slot])
    else $error("slot %0d: P2 lookup differs from a lookup of the shadow table", slot);
  end

  // Entry and allocation ways that each training slot starts from
  for (genvar slot = 0; slot < 4; slot++) begin : g_base_view
    int               chk_id;
    logic [CNT_W-1:0] chk_cnt;
    logic [ WAYS-1:0] chk_free;
    logic [ WAYS-1:0] chk_weak;

    always_comb begin
      chk_id  = int'(loop_id_tr[ID_W*slot+:ID_W]);
      chk_cnt = loop_cnt_tr[CNT_W*slot+:CNT_W];
      for (int way = 0; way < WAYS; way++) begin
        int id;
        id = int'(loop_set_tr[SET_W*slot+:SET_W]) * WAYS + way;
        chk_free[way] = !chk_shadow_valid[id];
        chk_weak[way] = chk_shadow_conf[id*CONF_W+:CONF_W] == '0;
      end
    end

    ap_base_view :
    assert property (trn_loop_valid |->
        loop_base_valid_tr[slot] == chk_shadow_valid[chk_id]
        && loop_base_same_tr[slot]
           == (chk_shadow_tag[chk_id*TAG_W+:TAG_W] == loop_tag_tr[TAG_W*slot+:TAG_W])
        && loop_base_dir_tr[slot] == chk_shadow_dir[chk_id]
        && loop_base_trip_tr[CNT_W*slot+:CNT_W] == chk_shadow_trip[chk_id*CNT_W+:CNT_W]
        && loop_base_conf_tr[CONF_W*slot+:CONF_W] == chk_shadow_conf[chk_id*CONF_W+:CONF_W]
        && loop_base_eq_tr[slot] == (chk_cnt == chk_shadow_trip[chk_id*CNT_W+:CNT_W])
        && loop_base_ge_tr[slot] == (chk_cnt >= chk_shadow_trip[chk_id*CNT_W+:CNT_W]))
    else $error("slot %0d: training view of entry %0d differs from the shadow table", slot, chk_id);

    ap_base_ways :
    assert property (trn_loop_valid |->
        loop_base_free_tr[WAYS*slot+:WAYS] == chk_free
        && loop_base_weak_tr[WAYS*slot+:WAYS] == chk_weak)
    else $error("slot %0d: free or weak ways of the allocation set differ from the shadow", slot);
  end

  // Reads of an entry that a pending write holds
  function automatic logic chk_pending(logic [ID_W-1:0] id);
    chk_pending = 1'b0;
    for (int slot = 0; slot < 4; slot++) begin
      if (loop_pend_we_tr[slot] && loop_pend_id_tr[ID_W*slot+:ID_W] == id) chk_pending = 1'b1;
    end
  endfunction

  for (genvar slot = 0; slot < 4; slot++) begin : g_pend_cover
    cp_pend_look :
    cover property (loop_match_p2[slot] && chk_pending(loop_entry_p2[ID_W*slot+:ID_W]));
    cp_pend_train :
    cover property (trn_loop_valid && loop_sv_tr[slot] && chk_pending(loop_id_tr[ID_W*slot+:ID_W]));
    cp_pend_alloc :
    cover property (loop_new_tr[slot] && chk_pending(loop_wid_tr[ID_W*slot+:ID_W]));
  end

  // ---------------------------------------------------------------------------
  // Prediction
  // ---------------------------------------------------------------------------

  for (genvar slot = 0; slot < 4; slot++) begin : g_slot
    ap_hit_looked :
    assert property (loop_hit_p3[slot] |-> $past(loop_look_p2[slot]))
    else $error("slot %0d: hit without a lookup", slot);

    ap_use_hit :
    assert property (loop_use_p3[slot] |-> loop_hit_p3[slot] && ctl_level == AKB_LVL_LOOP)
    else $error("slot %0d: loop used without a hit in LOOP level", slot);

    ap_miss_zero :
    assert property (!loop_hit_p3[slot] |->
        loop_id_p3[6*slot+:6] == '0 && !loop_dir_p3[slot] && !loop_pred_p3[slot])
    else $error("slot %0d: fields of a miss not zero", slot);

    ap_first_hit :
    assert property (loop_hit_p3[slot] == $past(loop_match_p2[slot] && !chk_seen_p2[slot]))
    else $error("slot %0d: hit differs from a first lookup hit of its entry in the pair", slot);

    ap_older_once :
    assert property (!(loop_older_inc_p3[slot] && loop_older_zero_p3[slot]))
    else $error("slot %0d: older pair both adds to and clears the count", slot);

    for (genvar later = slot + 1; later < 4; later++) begin : g_later
      ap_one_hit_per_entry :
      assert property (!(loop_hit_p3[slot] && loop_hit_p3[later]
                         && loop_id_p3[6*slot+:6] == loop_id_p3[6*later+:6]))
      else $error("slots %0d and %0d both report entry %0d", slot, later, loop_id_p3[6*slot+:6]);

      ap_cmt_one_hit_per_entry :
      assert property (pipe_cmt_valid[0] |->
                       !(chk_cmt_lhit[slot] && chk_cmt_lhit[later]
                         && chk_cmt_lid[6*slot+:6] == chk_cmt_lid[6*later+:6]))
      else $error("commit bus slots %0d and %0d record hits on one entry", slot, later);
    end

    cp_older_inc :
    cover property (loop_hit_p3[slot] && loop_older_inc_p3[slot]);
    cp_older_zero :
    cover property (loop_hit_p3[slot] && loop_older_zero_p3[slot]);

    cp_hit :
    cover property (loop_hit_p3[slot]);
    cp_alloc :
    cover property (loop_new_tr[slot]);
    cp_update :
    cover property (loop_we_tr[slot] && !loop_new_tr[slot]);
  end

  cp_b_drops_a_entry :
  cover property (loop_look_p2[2] && loop_look_p2[0] ##1 loop_hit_p3[0] && !loop_hit_p3[2]);

  // ---------------------------------------------------------------------------
  // Known outputs
  // ---------------------------------------------------------------------------

  ap_known :
  assert property (!$isunknown({loop_hit_p3, loop_use_p3, loop_pred_p3, loop_dir_p3}))
  else $error("control output unknown");

endmodule
