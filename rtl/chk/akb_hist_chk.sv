// =============================================================================
// akb_hist_chk.sv
// Bound checker for the history unit
// =============================================================================

module akb_hist_chk #(
    parameter int FTQ_DEPTH     = 48,
    parameter int RS_DEPTH      = 36,
    parameter int SNAP_INTERVAL = 8
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [                  31:0] ctl_key0,
    input logic [                  31:0] ctl_key1,
    input logic [                   1:0] pipe_valid_p1,
    input logic                          pipe_hart_p1,
    input logic                          pipe_blank_p1,
    input logic                          pipe_p1_disc_b,
    input logic                          pipe_hart_p3,
    input logic                          pipe_p3_override,
    input logic [                   1:0] pipe_cmt_valid,
    input logic                          pipe_cmt_hart,
    input logic [                  11:0] pipe_cmt_idx,
    input logic [                 683:0] pipe_cmt_entry,
    input logic [                  11:0] ftq_head_idx,
    input logic [                   1:0] ftq_rd_valid_rd,
    input logic [                   1:0] ftq_rd_all_rd,
    input logic [                  11:0] ftq_rd_idx_rd,
    input logic [                   1:0] ftq_rt_valid,
    input logic                          ftq_rt_hart,
    input logic [                  11:0] ftq_rt_idx,
    input logic [                 683:0] ftq_rt_entry,
    input logic [                   1:0] hist_repairing,
    input logic [                  25:0] hist_events,
    input logic [                  31:0] hist_key0_q,
    input logic [                  31:0] hist_key1_q,
    input logic [2*(48+RS_DEPTH*22)-1:0] hist_spec_q,
    input logic [2*(48+RS_DEPTH*22)-1:0] hist_final_q,
    input logic [2*(48+RS_DEPTH*22)-1:0] hist_rep_q,
    input logic [                   1:0] pipe_park_valid,
    input logic [                  11:0] hist_ce_valid,
    input logic [                  11:0] hist_ce_reach,
    input logic [                  11:0] hist_ce_cond,
    input logic [                  11:0] hist_ce_taken,
    input logic [                  11:0] hist_ce_nb,
    input logic [                 143:0] hist_ce_tag,
    input logic [                  23:0] hist_ce_pbits,
    input logic [                  11:0] hist_ce_lhit,
    input logic [                  11:0] hist_ce_ldir,
    input logic [                  71:0] hist_ce_lid,
    input logic [                   3:0] hist_own_reach,
    input logic [                   3:0] hist_own_cond,
    input logic [                   3:0] hist_own_taken,
    input logic [                   3:0] hist_own_nb,
    input logic [                  47:0] hist_own_tag,
    input logic [                   7:0] hist_own_pbits,
    input logic [                   3:0] hist_own_lhit,
    input logic [                   3:0] hist_own_ldir,
    input logic [                  23:0] hist_own_lid
);

  `include "akb_defs.vh"

  default clocking chk_cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int HST_W = AKB_GHIST_W + AKB_PATH_W + RS_DEPTH * AKB_RS_ENTRY_W;
  localparam int HALF = FTQ_DEPTH / 2;
  localparam int RS_W = RS_DEPTH * AKB_RS_ENTRY_W;

  // --------------------------------------------------------------------------
  // Parameters
  // --------------------------------------------------------------------------

  initial begin
    ap_snap_pow2 :
    assert ((SNAP_INTERVAL & (SNAP_INTERVAL - 1)) == 0)
    else $error("SNAP_INTERVAL %0d is not a power of two", SNAP_INTERVAL);
    ap_snap_half :
    assert ((HALF % SNAP_INTERVAL) == 0)
    else $error("SNAP_INTERVAL %0d does not divide the half size %0d", SNAP_INTERVAL, HALF);
    ap_depth_fit :
    assert (FTQ_DEPTH <= 64 && RS_DEPTH <= 63)
    else $error("FTQ_DEPTH or RS_DEPTH exceeds its field");
  end

  // --------------------------------------------------------------------------
  // Recency stack order
  // --------------------------------------------------------------------------

  // Valid entries form a prefix, tags are unique, and positions grow with
  // depth until they saturate. Tags already met are marked in a table, which
  // finds a repeated tag as the pairwise compare would, at far less cost.
  function automatic bit chk_rs_ok(input logic [RS_W-1:0] stack);
    logic [AKB_RS_ENTRY_W-1:0] upper;
    logic [AKB_RS_ENTRY_W-1:0] lower;
    logic [            4095:0] seen;
    bit                        ok;
    ok   = 1'b1;
    seen = '0;
    for (int depth = 0; depth + 1 < RS_DEPTH; depth++) begin
      upper = stack[depth*AKB_RS_ENTRY_W+:AKB_RS_ENTRY_W];
      lower = stack[(depth+1)*AKB_RS_ENTRY_W+:AKB_RS_ENTRY_W];
      if (lower[AKB_RSE_VALID_BIT] && !upper[AKB_RSE_VALID_BIT]) ok = 1'b0;
      if (lower[AKB_RSE_VALID_BIT] && upper[AKB_RSE_VALID_BIT]
          && !(lower[AKB_RSE_POS_LSB+:8] > upper[AKB_RSE_POS_LSB+:8])
          && !((lower[AKB_RSE_POS_LSB+:8] == 8'hFF) && (upper[AKB_RSE_POS_LSB+:8] == 8'hFF)))
        ok = 1'b0;
    end
    for (int depth = 0; depth < RS_DEPTH; depth++) begin
      upper = stack[depth*AKB_RS_ENTRY_W+:AKB_RS_ENTRY_W];
      if (upper[AKB_RSE_VALID_BIT]) begin
        if (seen[upper[AKB_RSE_TAG_LSB+:12]]) ok = 1'b0;
        seen[upper[AKB_RSE_TAG_LSB+:12]] = 1'b1;
      end
    end
    return ok;
  endfunction

  // Tag held by a valid recency stack entry
  function automatic bit chk_rs_has(input logic [HST_W-1:0] hist, input logic [11:0] tag);
    logic [AKB_RS_ENTRY_W-1:0] entry;
    bit found;
    found = 1'b0;
    for (int depth = 0; depth < RS_DEPTH; depth++) begin
      entry = hist[AKB_HST_RS_LSB+depth*AKB_RS_ENTRY_W+:AKB_RS_ENTRY_W];
      if (entry[AKB_RSE_VALID_BIT] && entry[AKB_RSE_TAG_LSB+:12] == tag) found = 1'b1;
    end
    return found;
  endfunction

  // Index of B for A at idx, wrapping within the half in two-hart mode or
  // within the FTQ in one-hart mode
  function automatic bit chk_next_idx(input logic [5:0] idx_a, input logic [5:0] idx_b);
    if (32'(idx_b) == 32'(idx_a) + 1) return 1'b1;
    if (32'(idx_a) == HALF - 1 && idx_b == 6'd0) return 1'b1;
    if (32'(idx_a) == FTQ_DEPTH - 1 && (idx_b == 6'd0 || 32'(idx_b) == HALF)) return 1'b1;
    return 1'b0;
  endfunction

  // Base rule of a repair, true when the replica is the base
  function automatic bit chk_from_rep(input logic [6:0] head, input logic [5:0] idx);
    logic [6:0] group;
    group = {1'b0, idx & 6'(~(SNAP_INTERVAL - 1))};
    return (group < head) && (head <= {1'b0, idx});
  endfunction

  // --------------------------------------------------------------------------
  // Port rules
  // --------------------------------------------------------------------------

  ap_events :
  assert property (hist_events == (26'(|hist_repairing) << AKB_EV_REPAIR_CYCLE))
  else $error("hist_events %h with repairing %b", hist_events, hist_repairing);

  ap_rt_head :
  assert property (ftq_rt_valid[0] |-> (ftq_rt_idx[5:0] == ftq_head_idx[ftq_rt_hart*6+:6]))
  else $error("retire of entry %0d, head is %0d", ftq_rt_idx[5:0], ftq_head_idx[ftq_rt_hart*6+:6]);

  ap_rt_lanes :
  assert property (ftq_rt_valid[1] |-> ftq_rt_valid[0] && chk_next_idx(
      ftq_rt_idx[5:0], ftq_rt_idx[11:6]
  ))
  else $error("retire lane 1 at entry %0d after lane 0 at %0d", ftq_rt_idx[11:6], ftq_rt_idx[5:0]);

  ap_cmt_idx :
  assert property (pipe_cmt_valid[0] |-> (32'(pipe_cmt_idx[5:0]) < FTQ_DEPTH))
  else $error("commit index %0d past the FTQ", pipe_cmt_idx[5:0]);

  ap_cmt_lanes :
  assert property (pipe_cmt_valid[1] |-> pipe_cmt_valid[0] && chk_next_idx(
      pipe_cmt_idx[5:0], pipe_cmt_idx[11:6]
  ))
  else
    $error("commit lane 1 at entry %0d after lane 0 at %0d", pipe_cmt_idx[11:6], pipe_cmt_idx[5:0]);

  // Lane 1 of the bus is zero unless it commits
  ap_cmt_lane1_zero :
  assert property (!pipe_cmt_valid[1] |-> (pipe_cmt_entry[2*AKB_CE_W-1:AKB_CE_W] == '0))
  else $error("commit lane 1 carries an entry without its valid");

  ap_p1_lanes :
  assert property (pipe_valid_p1[1] |-> pipe_valid_p1[0])
  else $error("P1 lane 1 valid without lane 0");

  // The 1D and SC rows hash registered keys, which must equal the keys in
  // force whenever a non-blank block or its retire is hashed
  ap_sc_key_p1 :
  assert property (pipe_valid_p1[0] && !pipe_blank_p1
                   |-> (pipe_hart_p1 ? (hist_key1_q == ctl_key1) : (hist_key0_q == ctl_key0)))
  else $error("P1 corrector rows of hart %0d hashed with a stale key", pipe_hart_p1);

  ap_sc_key_rt :
  assert property (ftq_rt_valid[0] && !ftq_rt_entry[AKB_CE_BLANK_BIT]
                   |-> (ftq_rt_hart ? (hist_key1_q == ctl_key1) : (hist_key0_q == ctl_key0)))
  else $error("retire corrector rows of hart %0d hashed with a stale key", ftq_rt_hart);

  cp_snap_lane1 :
  cover property (pipe_cmt_valid[1] && ((32'(pipe_cmt_idx[11:6]) % SNAP_INTERVAL) == 0));

  cp_rt_pair :
  cover property (ftq_rt_valid[1]);

  cp_p1_disc_b :
  cover property (pipe_valid_p1[1] && pipe_p1_disc_b);

  for (genvar hart = 0; hart < 2; hart++) begin : g_hart

    logic [5:0] rd_idx;
    logic [5:0] head_idx;
    logic       rd_repair;
    logic       rt_own;
    logic [2:0] age_q;
    logic       rd_repair_q;
    logic       rd_flush_q;
    logic [5:0] rd_idx_q;
    logic [6:0] head_next_q;
    logic       rt_own_q;
    logic       repairing_q;
    logic       repairing_qq;
    logic       base_rep;
    logic       base_rep_decided;
    logic [6:0] replay_len;

    assign rd_idx = ftq_rd_idx_rd[hart*6+:6];
    assign head_idx = ftq_head_idx[hart*6+:6];
    assign rd_repair = ftq_rd_valid_rd[hart] && !ftq_rd_all_rd[hart];
    assign rt_own = ftq_rt_valid[0] && (ftq_rt_hart == hart);

    // The order of a stack is worked out again only in a cycle in which
    // the stack differs from the one last checked, and the result is
    // asserted at every clock edge, as a concurrent assertion would be.
    logic [RS_W-1:0] spec_rs;
    logic [RS_W-1:0] final_rs;
    logic [RS_W-1:0] rep_rs;
    logic [RS_W-1:0] spec_rs_last;
    logic [RS_W-1:0] final_rs_last;
    logic [RS_W-1:0] rep_rs_last;
    bit              spec_rs_ok;
    bit              final_rs_ok;
    bit              rep_rs_ok;
    bit              order_known = 1'b0;

    assign spec_rs  = hist_spec_q[hart*HST_W+AKB_HST_RS_LSB+:RS_W];
    assign final_rs = hist_final_q[hart*HST_W+AKB_HST_RS_LSB+:RS_W];
    assign rep_rs   = hist_rep_q[hart*HST_W+AKB_HST_RS_LSB+:RS_W];

    always @(posedge clk) begin
      if (!order_known || spec_rs != spec_rs_last) begin
        spec_rs_ok   = chk_rs_ok(spec_rs);
        spec_rs_last = spec_rs;
      end
      if (!order_known || final_rs != final_rs_last) begin
        final_rs_ok   = chk_rs_ok(final_rs);
        final_rs_last = final_rs;
      end
      if (!order_known || rep_rs != rep_rs_last) begin
        rep_rs_ok   = chk_rs_ok(rep_rs);
        rep_rs_last = rep_rs;
      end
      order_known = 1'b1;

      if (rst_n) begin
        ap_spec_order :
        assert (spec_rs_ok)
        else $error("hart %0d H_spec recency stack out of order", hart);

        ap_final_order :
        assert (final_rs_ok)
        else $error("hart %0d H_final recency stack out of order", hart);

        ap_rep_order :
        assert (rep_rs_ok)
        else $error("hart %0d replica recency stack out of order", hart);
      end
    end

    ap_rd_idx :
    assert property (rd_repair |-> (32'(rd_idx) < FTQ_DEPTH))
    else $error("hart %0d redirect index %0d past the FTQ", hart, rd_idx);

    ap_head_idx :
    assert property (32'(head_idx) < FTQ_DEPTH)
    else $error("hart %0d head %0d past the FTQ", hart, head_idx);

    ap_no_cmt_repair :
    assert property (pipe_cmt_valid[0] && (pipe_cmt_hart == hart) |-> !hist_repairing[hart])
    else $error("hart %0d commit during repair", hart);

    ap_no_cmt_accept :
    assert property (pipe_cmt_valid[0] && (pipe_cmt_hart == hart) |-> !ftq_rd_valid_rd[hart])
    else $error("hart %0d commit in the cycle of its redirect", hart);

    // Lane 0 of the commit update, taken from P3 or the park copy by the
    // registered park valid, must be the lane 0 of the commit bus. Only
    // reached slots are compared, because the update reads no other field.
    logic [1:0] cmt_reach;
    logic [1:0] own_reach;
    assign cmt_reach = hist_ce_valid[4+:2] & hist_ce_reach[4+:2];
    assign own_reach = hist_own_reach[hart*2+:2];

    ap_own_reach :
    assert property (pipe_cmt_valid[0] && (pipe_cmt_hart == hart) |-> own_reach == cmt_reach)
    else
      $error(
          "hart %0d commit update reach %b, commit bus %b (park %b)",
          hart,
          own_reach,
          cmt_reach,
          pipe_park_valid[hart]
      );

    for (genvar slot = 0; slot < 2; slot++) begin : g_own_slot
      ap_own_slot :
      assert property (pipe_cmt_valid[0] && (pipe_cmt_hart == hart) && cmt_reach[slot]
                       |-> (hist_own_cond[hart*2+slot] == hist_ce_cond[4+slot])
                           && (hist_own_taken[hart*2+slot] == hist_ce_taken[4+slot])
                           && (hist_own_nb[hart*2+slot] == hist_ce_nb[4+slot])
                           && (hist_own_tag[(hart*2+slot)*12+:12] == hist_ce_tag[(4+slot)*12+:12])
                           && (hist_own_pbits[(hart*2+slot)*2+:2] == hist_ce_pbits[(4+slot)*2+:2])
                           && (hist_own_lhit[hart*2+slot] == hist_ce_lhit[4+slot])
                           && (hist_own_ldir[hart*2+slot] == hist_ce_ldir[4+slot])
                           && (hist_own_lid[(hart*2+slot)*6+:6] == hist_ce_lid[(4+slot)*6+:6]))
      else
        $error(
            "hart %0d commit update slot %0d differs from the commit bus (park %b)",
            hart,
            slot,
            pipe_park_valid[hart]
        );
    end

    cp_own_park :
    cover property (pipe_cmt_valid[0] && (pipe_cmt_hart == hart) && pipe_park_valid[hart]);

    ap_no_p1_repair :
    assert property (pipe_valid_p1[0] && !pipe_blank_p1 && (pipe_hart_p1 == hart)
                     |-> !hist_repairing[hart])
    else $error("hart %0d P1 block during repair", hart);

    // --------------------------------------------------------------------------
    // Repair timing
    // --------------------------------------------------------------------------

    // Previous cycle
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_repair_q <= 1'b0;
        rd_flush_q  <= 1'b0;
        rd_idx_q    <= 6'd0;
        head_next_q <= 7'd0;
        rt_own_q    <= 1'b0;
        repairing_q <= 1'b0;
        repairing_qq <= 1'b0;
      end else begin
        rd_repair_q <= rd_repair;
        rd_flush_q <= ftq_rd_valid_rd[hart] && ftq_rd_all_rd[hart];
        rd_idx_q <= rd_idx;
        head_next_q <= (rt_own && ftq_rt_valid[1]) ? 7'(ftq_rt_idx[11:6]) + 7'd1
                                                   : {1'b0, head_idx} + 7'(rt_own);
        rt_own_q <= rt_own;
        repairing_q <= hist_repairing[hart];
        repairing_qq <= repairing_q;
      end
    end

    // The engine decides the base rule in the accepting cycle on the head
    // that a retire of that cycle leaves, one or two entries on, so the head
    // must not move otherwise.
    assign base_rep = chk_from_rep({1'b0, head_idx}, rd_idx_q);
    assign base_rep_decided = chk_from_rep(head_next_q, rd_idx_q);

    ap_head_base :
    assert property (rd_repair_q |-> (base_rep == base_rep_decided))
    else $error("hart %0d head %0d moved other than by a retire before the base", hart, head_idx);

    ap_no_rt_flush :
    assert property (rt_own |-> !rd_flush_q)
    else $error("hart %0d retire in the cycle after a flush-all", hart);

    // Cycles since the last accepted redirect, saturating at seven
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        age_q <= 3'd7;
      end else if (ftq_rd_valid_rd[hart]) begin
        age_q <= 3'd1;
      end else if (age_q != 3'd7) begin
        age_q <= age_q + 3'd1;
      end
    end

    // Entries replayed by the repair of the last cycle's redirect
    assign replay_len = 7'(rd_idx_q) + 7'd1
        - (base_rep ? {1'b0, head_idx} : {1'b0, rd_idx_q & 6'(~(SNAP_INTERVAL - 1))});

    // The hart repairs until the cycle before its last replay step, which
    // comes at most four cycles after the accepting one.
    ap_repair_start :
    assert property (age_q == 3'd1 |-> hist_repairing[hart] == (rd_repair_q && (replay_len > 7'd2)))
    else $error("hart %0d repairing %b in the cycle after a redirect", hart, hist_repairing[hart]);

    ap_repair_bound :
    assert property (hist_repairing[hart] |-> (age_q >= 3'd1) && (age_q <= 3'd3))
    else $error("hart %0d repairing %0d cycles after its redirect", hart, age_q);

    ap_repair_run :
    assert property (hist_repairing[hart] && (age_q > 3'd1) |-> repairing_q)
    else $error("hart %0d repair resumed after it ended", hart);

    cp_repair_snapshot :
    cover property (rd_repair_q && !base_rep);

    cp_repair_replica :
    cover property (rd_repair_q && base_rep);

    cp_repair_head_moved :
    cover property (rd_repair_q && rt_own_q && base_rep);

    cp_repair_long :
    cover property (age_q == 3'd3 && hist_repairing[hart]);

    cp_restart :
    cover property (hist_repairing[hart] && ftq_rd_valid_rd[hart]);

    cp_flush_all :
    cover property (ftq_rd_valid_rd[hart] && ftq_rd_all_rd[hart]);

    // --------------------------------------------------------------------------
    // Recency stack eviction and return
    // --------------------------------------------------------------------------

    // An eviction is a P1 update of H_spec that pushes the deepest valid
    // entry out. Its tag is kept until a repair load brings it back.
    logic [         HST_W-1:0] spec;
    logic [AKB_RS_ENTRY_W-1:0] deepest;
    logic                      p1_own;
    logic                      p1_own_q;
    logic                      deepest_valid_q;
    logic [              11:0] deepest_tag_q;
    logic                      evicted;
    logic                      evicted_valid_q;
    logic [              11:0] evicted_tag_q;
    logic                      evicted_held_q;

    assign spec = hist_spec_q[hart*HST_W+:HST_W];
    assign deepest = spec[AKB_HST_RS_LSB+(RS_DEPTH-1)*AKB_RS_ENTRY_W+:AKB_RS_ENTRY_W];
    assign p1_own = pipe_valid_p1[0] && !pipe_blank_p1 && (pipe_hart_p1 == hart) &&
                    !hist_repairing[hart] && !ftq_rd_valid_rd[hart] &&
                    !(pipe_p3_override && (pipe_hart_p3 == hart));
    assign evicted = p1_own_q && deepest_valid_q && !chk_rs_has(spec, deepest_tag_q);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        p1_own_q        <= 1'b0;
        deepest_valid_q <= 1'b0;
        deepest_tag_q   <= 12'd0;
        evicted_valid_q <= 1'b0;
        evicted_tag_q   <= 12'd0;
        evicted_held_q  <= 1'b0;
      end else begin
        p1_own_q        <= p1_own;
        deepest_valid_q <= deepest[AKB_RSE_VALID_BIT];
        deepest_tag_q   <= deepest[AKB_RSE_TAG_LSB+:12];
        if (evicted) begin
          evicted_valid_q <= 1'b1;
          evicted_tag_q   <= deepest_tag_q;
        end
        evicted_held_q <= chk_rs_has(spec, evicted ? deepest_tag_q : evicted_tag_q);
      end
    end

    cp_rs_evict :
    cover property (evicted);

    // H_spec shows the repaired stack one cycle after the last replay step,
    // which is the first cycle with hist_repairing low again.
    cp_rs_return :
    cover property (evicted_valid_q && !evicted_held_q && repairing_qq && !repairing_q &&
                    chk_rs_has(
        spec, evicted_tag_q
    ));

  end

endmodule
