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
    input logic [ 15:0] loop_set_tr,
    input logic [ 39:0] loop_tag_tr,
    input logic [  3:0] loop_look_p2,
    input logic [ 63:0] loop_valid,
    input logic [639:0] loop_trip,
    input logic [127:0] loop_conf,
    input logic [  3:0] loop_we_tr,
    input logic [  3:0] loop_new_tr,
    input logic [ 23:0] loop_wid_tr,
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
                   && loop_cnt_tr == trn_loop_cnt && loop_hot_tr == trn_loop_hot)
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

    if (slot >= 2) begin : g_lane_b
      ap_b_not_a_entry :
      assert property (loop_hit_p3[slot] |->
          !(loop_hit_p3[0] && loop_id_p3[6*slot+:6] == loop_id_p3[0+:6])
          && !(loop_hit_p3[1] && loop_id_p3[6*slot+:6] == loop_id_p3[6+:6]))
      else $error("slot %0d of B reports the entry that A hit", slot);
    end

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
