// ============================================================================
// akb_hist_chk.sv
// Bound checker for the history unit
// ============================================================================

module akb_hist_chk #(
    parameter int FTQ_DEPTH     = 48,
    parameter int RS_DEPTH      = 36,
    parameter int SNAP_INTERVAL = 8
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          ctl_two_hart,
    input logic                          pipe_valid_p1,
    input logic                          pipe_hart_p1,
    input logic                          pipe_blank_p1,
    input logic                          pipe_cmt_valid,
    input logic                          pipe_cmt_hart,
    input logic [                   5:0] pipe_cmt_idx,
    input logic [                  11:0] ftq_head_idx,
    input logic [                   1:0] ftq_rd_valid_rd,
    input logic [                   1:0] ftq_rd_all_rd,
    input logic [                  11:0] ftq_rd_idx_rd,
    input logic                          ftq_rt_valid,
    input logic                          ftq_rt_hart,
    input logic [                   5:0] ftq_rt_idx,
    input logic [                   1:0] hist_repairing,
    input logic [                  15:0] hist_events,
    input logic [2*(48+RS_DEPTH*22)-1:0] hist_spec_q,
    input logic [2*(48+RS_DEPTH*22)-1:0] hist_final_q,
    input logic [2*(48+RS_DEPTH*22)-1:0] hist_rep_q
);

  `include "akb_defs.vh"

  default clocking chk_cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int HST_W = AKB_GHIST_W + AKB_PATH_W + RS_DEPTH * AKB_RS_ENTRY_W;
  localparam int HALF = FTQ_DEPTH / 2;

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
  // depth until they saturate.
  function automatic bit chk_rs_ok(input logic [HST_W-1:0] hist);
    logic [AKB_RS_ENTRY_W-1:0] upper;
    logic [AKB_RS_ENTRY_W-1:0] lower;
    bit ok;
    ok = 1'b1;
    for (int depth = 0; depth + 1 < RS_DEPTH; depth++) begin
      upper = hist[AKB_HST_RS_LSB+depth*AKB_RS_ENTRY_W+:AKB_RS_ENTRY_W];
      lower = hist[AKB_HST_RS_LSB+(depth+1)*AKB_RS_ENTRY_W+:AKB_RS_ENTRY_W];
      if (lower[AKB_RSE_VALID_BIT] && !upper[AKB_RSE_VALID_BIT]) ok = 1'b0;
      if (lower[AKB_RSE_VALID_BIT] && upper[AKB_RSE_VALID_BIT]
          && !(lower[AKB_RSE_POS_LSB+:8] > upper[AKB_RSE_POS_LSB+:8])
          && !((lower[AKB_RSE_POS_LSB+:8] == 8'hFF) && (upper[AKB_RSE_POS_LSB+:8] == 8'hFF)))
        ok = 1'b0;
    end
    for (int first = 0; first < RS_DEPTH; first++) begin
      for (int second = first + 1; second < RS_DEPTH; second++) begin
        upper = hist[AKB_HST_RS_LSB+first*AKB_RS_ENTRY_W+:AKB_RS_ENTRY_W];
        lower = hist[AKB_HST_RS_LSB+second*AKB_RS_ENTRY_W+:AKB_RS_ENTRY_W];
        if (upper[AKB_RSE_VALID_BIT] && lower[AKB_RSE_VALID_BIT]
            && (upper[AKB_RSE_TAG_LSB+:12] == lower[AKB_RSE_TAG_LSB+:12]))
          ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // --------------------------------------------------------------------------
  // Port rules
  // --------------------------------------------------------------------------

  ap_events :
  assert property (hist_events == (16'(|hist_repairing) << AKB_EV_REPAIR_CYCLE))
  else $error("hist_events %h with repairing %b", hist_events, hist_repairing);

  ap_rt_head :
  assert property (ftq_rt_valid |-> (ftq_rt_idx == ftq_head_idx[ftq_rt_hart*6+:6]))
  else $error("retire of entry %0d, head is %0d", ftq_rt_idx, ftq_head_idx[ftq_rt_hart*6+:6]);

  ap_cmt_idx :
  assert property (pipe_cmt_valid |-> (32'(pipe_cmt_idx) < FTQ_DEPTH))
  else $error("commit index %0d past the FTQ", pipe_cmt_idx);

  for (genvar hart = 0; hart < 2; hart++) begin : g_hart

    logic [5:0] rd_idx;
    logic [5:0] head_idx;
    logic [1:0] busy_run_q;
    logic       busy_long;

    assign rd_idx   = ftq_rd_idx_rd[hart*6+:6];
    assign head_idx = ftq_head_idx[hart*6+:6];

    ap_spec_order :
    assert property (chk_rs_ok(hist_spec_q[hart*HST_W+:HST_W]))
    else $error("hart %0d H_spec recency stack out of order", hart);

    ap_final_order :
    assert property (chk_rs_ok(hist_final_q[hart*HST_W+:HST_W]))
    else $error("hart %0d H_final recency stack out of order", hart);

    ap_rep_order :
    assert property (chk_rs_ok(hist_rep_q[hart*HST_W+:HST_W]))
    else $error("hart %0d replica recency stack out of order", hart);

    ap_rd_idx :
    assert property (ftq_rd_valid_rd[hart] && !ftq_rd_all_rd[hart] |-> (32'(rd_idx) < FTQ_DEPTH))
    else $error("hart %0d redirect index %0d past the FTQ", hart, rd_idx);

    ap_rd_half :
    assert property (ftq_rd_valid_rd[hart] && !ftq_rd_all_rd[hart] && ctl_two_hart
                     |-> (32'(rd_idx) / HALF == hart))
    else $error("hart %0d redirect index %0d outside its half", hart, rd_idx);

    ap_head_idx :
    assert property (32'(head_idx) < FTQ_DEPTH)
    else $error("hart %0d head %0d past the FTQ", hart, head_idx);

    ap_no_cmt_repair :
    assert property (pipe_cmt_valid && (pipe_cmt_hart == hart) |-> !hist_repairing[hart])
    else $error("hart %0d commit during repair", hart);

    ap_no_p1_repair :
    assert property (pipe_valid_p1 && !pipe_blank_p1 && (pipe_hart_p1 == hart)
                     |-> !hist_repairing[hart])
    else $error("hart %0d P1 block during repair", hart);

    // Repair replays at most eight entries, so it is busy for at most three
    // cycles after the accepting one unless a new redirect restarts it.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        busy_run_q <= 2'd0;
      end else if (!hist_repairing[hart] || ftq_rd_valid_rd[hart]) begin
        busy_run_q <= 2'd0;
      end else if (busy_run_q != 2'd3) begin
        busy_run_q <= busy_run_q + 2'd1;
      end
    end

    assign busy_long = (busy_run_q == 2'd3) && hist_repairing[hart] && !ftq_rd_valid_rd[hart];

    ap_repair_bound :
    assert property (!busy_long)
    else $error("hart %0d repairing for more than three cycles", hart);

    cp_repair_snapshot :
    cover property (ftq_rd_valid_rd[hart] && !ftq_rd_all_rd[hart]
                    && !(((rd_idx & 6'(~(SNAP_INTERVAL - 1))) < head_idx) && (head_idx <= rd_idx)));

    cp_repair_replica :
    cover property (ftq_rd_valid_rd[hart] && !ftq_rd_all_rd[hart]
                    && ((rd_idx & 6'(~(SNAP_INTERVAL - 1))) < head_idx) && (head_idx <= rd_idx));

    cp_repair_long :
    cover property (busy_run_q == 2'd2 && hist_repairing[hart]);

    cp_restart :
    cover property (hist_repairing[hart] && ftq_rd_valid_rd[hart]);

    cp_flush_all :
    cover property (ftq_rd_valid_rd[hart] && ftq_rd_all_rd[hart]);

  end

endmodule
