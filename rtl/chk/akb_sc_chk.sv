// =============================================================================
// akb_sc_chk.sv
// Bound checker for the statistical corrector
// =============================================================================

module akb_sc_chk (
    input logic        clk,
    input logic        clk_tables,
    input logic        rst_n,
    input logic        ctl_sweep,
    input logic [ 7:0] ctl_sweep_row,
    input logic        bfn_wread_p1,
    input logic        bfn_rd1_grant,
    input logic [ 1:0] sc_read_p1,
    input logic [ 1:0] sc_half_p1,
    input logic [15:0] sc_bias_row_p1,
    input logic [15:0] hist_sc_short_p1,
    input logic [15:0] hist_sc_long_p1,
    input logic [ 1:0] sc_half_p2,
    input logic [47:0] sc_bias_half_rdata,
    input logic [23:0] sc_short_half_rdata,
    input logic [23:0] sc_long_half_rdata,
    input logic [ 1:0] trn_sc_rvalid,
    input logic [15:0] trn_sc_bias_row,
    input logic [15:0] trn_sc_short_row,
    input logic [15:0] trn_sc_long_row,
    input logic [ 1:0] trn_sc_we,
    input logic [15:0] trn_sc_wbias_row,
    input logic [15:0] trn_sc_wshort_row,
    input logic [15:0] trn_sc_wlong_row,
    input logic [47:0] trn_sc_bias_wdata,
    input logic [23:0] trn_sc_short_wdata,
    input logic [23:0] trn_sc_long_wdata,
    input logic        trn_sc_theta_we,
    input logic [ 7:0] trn_sc_theta,
    input logic [ 7:0] sc_sign_p3,
    input logic [ 7:0] sc_conf_p3,
    input logic [47:0] sc_bias_rdata_tr,
    input logic [23:0] sc_short_rdata_tr,
    input logic [23:0] sc_long_rdata_tr,
    input logic [ 7:0] sc_theta,
    input logic [ 5:0] sc_tc
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "akb_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam int ROWS = AKB_SC_ROWS;
  localparam int BIAS_W = AKB_SC_BIAS_BITS;
  localparam int HIST_W = AKB_SC_HIST_BITS;

  default clocking chk_cb @(posedge clk);
  endclocking

  // Reset enters the checker as a sampled disable as well as an async reset
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Lanes whose three rows lie in one half
  logic [1:0] chk_job_one_half;
  logic [1:0] chk_write_one_half;

  for (genvar lane = 0; lane < 2; lane++) begin : g_one_half
    assign chk_job_one_half[lane] = trn_sc_bias_row[8*lane] == trn_sc_short_row[8*lane] &&
        trn_sc_bias_row[8*lane] == trn_sc_long_row[8*lane];
    assign chk_write_one_half[lane] = trn_sc_wbias_row[8*lane] == trn_sc_wshort_row[8*lane] &&
        trn_sc_wbias_row[8*lane] == trn_sc_wlong_row[8*lane];
  end

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------

  ap_read_exclusive :
  assert property (!(bfn_wread_p1 && bfn_rd1_grant))
  else $error("prediction read and training grant in one cycle");

  ap_grant_sweep :
  assert property (ctl_sweep |-> !bfn_rd1_grant && !bfn_wread_p1)
  else $error("SC read during the sweep");

  ap_pair_halves :
  assert property (sc_read_p1 == 2'b11 |-> sc_half_p1[0] != sc_half_p1[1])
  else $error("both blocks of a pair in one SC half");

  ap_pred_row_half :
  assert property (bfn_wread_p1 |-> (sc_read_p1[0] |-> sc_bias_row_p1[0] == sc_half_p1[0] &&
      hist_sc_short_p1[0] == sc_half_p1[0] && hist_sc_long_p1[0] == sc_half_p1[0]) and
      (sc_read_p1[1] |-> sc_bias_row_p1[8] == sc_half_p1[1] &&
      hist_sc_short_p1[8] == sc_half_p1[1] && hist_sc_long_p1[8] == sc_half_p1[1]))
  else $error("SC row outside the half of its block");

  ap_job_halves :
  assert property (bfn_rd1_grant && trn_sc_rvalid == 2'b11 |->
      trn_sc_bias_row[0] != trn_sc_bias_row[8])
  else $error("both SC rows of a training read in one half");

  ap_job_row_half :
  assert property (bfn_rd1_grant |-> (trn_sc_rvalid & ~chk_job_one_half) == 2'b00)
  else $error("SC rows of one training lane in different halves");

  // ---------------------------------------------------------------------------
  // Write port and threshold
  // ---------------------------------------------------------------------------

  ap_write_halves :
  assert property (trn_sc_we == 2'b11 |-> trn_sc_wbias_row[0] != trn_sc_wbias_row[8])
  else $error("both SC writes in one half");

  ap_write_row_half :
  assert property ((trn_sc_we & ~chk_write_one_half) == 2'b00)
  else $error("SC writes of one lane in different halves");

  ap_write_sweep :
  assert property (ctl_sweep |-> trn_sc_we == 2'b00 && !trn_sc_theta_we)
  else $error("SC training write during the sweep");

  ap_sweep_theta :
  assert property (ctl_sweep |=> sc_theta == AKB_SC_THETA_INIT[7:0] && sc_tc == 6'd0)
  else $error("SC threshold not cleared by the sweep");

  ap_theta_hold :
  assert property (!ctl_sweep && !trn_sc_theta_we |=> $stable(sc_theta) && $stable(sc_tc))
  else $error("SC threshold moved without a write");

  // ---------------------------------------------------------------------------
  // Shadow tables
  // ---------------------------------------------------------------------------
  // Every read is compared with a copy written by the sweep and the commits.
  // A row is compared once the copy holds it.

  logic [BIAS_W-1:0] chk_bias[ROWS];
  logic [HIST_W-1:0] chk_short[ROWS];
  logic [HIST_W-1:0] chk_long[ROWS];
  logic [ROWS-1:0] chk_bias_known;
  logic [ROWS-1:0] chk_short_known;
  logic [ROWS-1:0] chk_long_known;

  always_ff @(posedge clk_tables or negedge rst_n) begin
    if (!rst_n) begin
      chk_bias_known  <= '0;
      chk_short_known <= '0;
      chk_long_known  <= '0;
    end else if (ctl_sweep) begin
      for (int half = 0; half < 2; half++) begin
        chk_bias[{ctl_sweep_row[6:0], half[0]}] <= '0;
        chk_short[{ctl_sweep_row[6:0], half[0]}] <= '0;
        chk_long[{ctl_sweep_row[6:0], half[0]}] <= '0;
        chk_bias_known[{ctl_sweep_row[6:0], half[0]}] <= 1'b1;
        chk_short_known[{ctl_sweep_row[6:0], half[0]}] <= 1'b1;
        chk_long_known[{ctl_sweep_row[6:0], half[0]}] <= 1'b1;
      end
    end else begin
      for (int lane = 0; lane < AKB_LANES; lane++) begin
        if (trn_sc_we[lane]) begin
          chk_bias[trn_sc_wbias_row[8*lane+:8]] <= trn_sc_bias_wdata[BIAS_W*lane+:BIAS_W];
          chk_short[trn_sc_wshort_row[8*lane+:8]] <= trn_sc_short_wdata[HIST_W*lane+:HIST_W];
          chk_long[trn_sc_wlong_row[8*lane+:8]] <= trn_sc_long_wdata[HIST_W*lane+:HIST_W];
        end
      end
    end
  end

  // Prediction reads, compared in P2
  logic [ 1:0] chk_pred_p2;
  logic [15:0] chk_bias_row_p2;
  logic [15:0] chk_short_row_p2;
  logic [15:0] chk_long_row_p2;
  logic [ 1:0] chk_job_q;
  logic [15:0] chk_job_bias_q;
  logic [15:0] chk_job_short_q;
  logic [15:0] chk_job_long_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_pred_p2 <= 2'b00;
      chk_job_q   <= 2'b00;
    end else begin
      chk_pred_p2 <= sc_read_p1 & {2{bfn_wread_p1}};
      chk_job_q   <= trn_sc_rvalid & {2{bfn_rd1_grant}};
    end
  end

  always_ff @(posedge clk) begin
    chk_bias_row_p2  <= sc_bias_row_p1;
    chk_short_row_p2 <= hist_sc_short_p1;
    chk_long_row_p2  <= hist_sc_long_p1;
    chk_job_bias_q   <= trn_sc_bias_row;
    chk_job_short_q  <= trn_sc_short_row;
    chk_job_long_q   <= trn_sc_long_row;
  end

  for (genvar lane = 0; lane < AKB_LANES; lane++) begin : g_lane
    wire [7:0] chk_brow = chk_bias_row_p2[8*lane+:8];
    wire [7:0] chk_srow = chk_short_row_p2[8*lane+:8];
    wire [7:0] chk_lrow = chk_long_row_p2[8*lane+:8];
    wire [7:0] chk_jbrow = chk_job_bias_q[8*lane+:8];
    wire [7:0] chk_jsrow = chk_job_short_q[8*lane+:8];
    wire [7:0] chk_jlrow = chk_job_long_q[8*lane+:8];

    ap_pred_half_p2 :
    assert property (chk_pred_p2[lane] |-> sc_half_p2[lane] == chk_brow[0])
    else $error("P2 half of lane %0d lost", lane);

    ap_pred_bias :
    assert property (chk_pred_p2[lane] && chk_bias_known[chk_brow] |->
        sc_bias_half_rdata[BIAS_W*chk_brow[0]+:BIAS_W] == chk_bias[chk_brow])
    else $error("P2 bias row of lane %0d differs from the shadow table", lane);

    ap_pred_short :
    assert property (chk_pred_p2[lane] && chk_short_known[chk_srow] |->
        sc_short_half_rdata[HIST_W*chk_srow[0]+:HIST_W] == chk_short[chk_srow])
    else $error("P2 short row of lane %0d differs from the shadow table", lane);

    ap_pred_long :
    assert property (chk_pred_p2[lane] && chk_long_known[chk_lrow] |->
        sc_long_half_rdata[HIST_W*chk_lrow[0]+:HIST_W] == chk_long[chk_lrow])
    else $error("P2 long row of lane %0d differs from the shadow table", lane);

    ap_job_bias :
    assert property (chk_job_q[lane] && chk_bias_known[chk_jbrow] |->
        sc_bias_rdata_tr[BIAS_W*lane+:BIAS_W] == chk_bias[chk_jbrow])
    else $error("training bias row of lane %0d differs from the shadow table", lane);

    ap_job_short :
    assert property (chk_job_q[lane] && chk_short_known[chk_jsrow] |->
        sc_short_rdata_tr[HIST_W*lane+:HIST_W] == chk_short[chk_jsrow])
    else $error("training short row of lane %0d differs from the shadow table", lane);

    ap_job_long :
    assert property (chk_job_q[lane] && chk_long_known[chk_jlrow] |->
        sc_long_rdata_tr[HIST_W*lane+:HIST_W] == chk_long[chk_jlrow])
    else $error("training long row of lane %0d differs from the shadow table", lane);
  end

  // ---------------------------------------------------------------------------
  // P3 bits
  // ---------------------------------------------------------------------------

  ap_p3_known :
  assert property (!$isunknown(sc_sign_p3) && !$isunknown(sc_conf_p3))
  else $error("unknown SC bits in P3");

  // ---------------------------------------------------------------------------
  // Covers
  // ---------------------------------------------------------------------------

  // A training write and a prediction read of one row in one cycle
  logic chk_row_conflict;

  always_comb begin
    chk_row_conflict = 1'b0;
    for (int read = 0; read < 2; read++) begin
      for (int write = 0; write < 2; write++) begin
        if (bfn_wread_p1 && sc_read_p1[read] && trn_sc_we[write] &&
            (sc_bias_row_p1[8*read+:8] == trn_sc_wbias_row[8*write+:8] ||
             hist_sc_short_p1[8*read+:8] == trn_sc_wshort_row[8*write+:8] ||
             hist_sc_long_p1[8*read+:8] == trn_sc_wlong_row[8*write+:8]))
          chk_row_conflict = 1'b1;
      end
    end
  end

  cp_pred_pair :
  cover property (bfn_wread_p1 && sc_read_p1 == 2'b11);

  cp_sc_row_conflict :
  cover property (!ctl_sweep && chk_row_conflict);

  cp_sc_theta_up :
  cover property (trn_sc_theta_we && trn_sc_theta > sc_theta);

  cp_sc_theta_down :
  cover property (trn_sc_theta_we && trn_sc_theta < sc_theta);

endmodule
