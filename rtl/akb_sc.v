// =============================================================================
// akb_sc.v
// Statistical corrector tables, sums and threshold
// =============================================================================

module akb_sc (
    input  wire        clk,
    input  wire        clk_tables,
    input  wire        rst_n,
    input  wire [ 1:0] ctl_level,
    input  wire [31:0] ctl_key0,
    input  wire [31:0] ctl_key1,
    input  wire        ctl_sweep,
    input  wire [ 7:0] ctl_sweep_row,
    input  wire [ 1:0] pipe_valid_p1,
    input  wire        pipe_hart_p1,
    input  wire [93:0] pipe_pc_p1,
    input  wire        pipe_blank_p1,
    input  wire        bfn_wread_p1,
    input  wire        bfn_rd1_grant,
    input  wire [15:0] hist_sc_short_p1,
    input  wire [15:0] hist_sc_long_p1,
    input  wire [ 1:0] trn_sc_rvalid,
    input  wire [15:0] trn_sc_bias_row,
    input  wire [15:0] trn_sc_short_row,
    input  wire [15:0] trn_sc_long_row,
    input  wire [ 1:0] trn_sc_we,
    input  wire [15:0] trn_sc_wbias_row,
    input  wire [15:0] trn_sc_wshort_row,
    input  wire [15:0] trn_sc_wlong_row,
    input  wire [47:0] trn_sc_bias_wdata,
    input  wire [23:0] trn_sc_short_wdata,
    input  wire [23:0] trn_sc_long_wdata,
    input  wire        trn_sc_theta_we,
    input  wire [ 7:0] trn_sc_theta,
    input  wire [ 5:0] trn_sc_tc,
    output wire [ 7:0] sc_sign_p3,
    output wire [ 7:0] sc_conf_p3,
    output wire [47:0] sc_bias_rdata_tr,
    output wire [23:0] sc_short_rdata_tr,
    output wire [23:0] sc_long_rdata_tr,
    output wire [ 7:0] sc_theta,
    output wire [ 5:0] sc_tc
);

  // Shared definitions, not all of which are used here
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "akb_defs.vh"
  `include "akb_hash.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HALVES = 2;
  localparam integer ROW_W = AKB_SC_ROW_W;
  localparam integer WORD_W = AKB_SC_WORD_W;
  localparam integer CTR_W = AKB_SC_CTR_W;
  localparam integer SUM_W = AKB_SC_SUM_W;
  localparam integer BIAS_BITS = AKB_SC_BIAS_BITS;
  localparam integer HIST_BITS = AKB_SC_HIST_BITS;
  localparam integer DIRS = 2;
  localparam integer TOTAL_W = SUM_W - 1;
  localparam integer EXT_W = TOTAL_W - CTR_W;
  localparam integer BITS_P3 = AKB_LANES * AKB_SLOTS * DIRS;
  localparam [AKB_SC_THETA_W-1:0] THETA_RESET = AKB_SC_THETA_INIT[AKB_SC_THETA_W-1:0];

  // No table has more than 128 words per half, so the top sweep row bit is
  // not needed
  wire sc_unused_sweep_row = ctl_sweep_row[AKB_SWEEP_ROW_W-1];

  // ===========================================================================
  // P1 rows, one block per half
  // ===========================================================================

  wire sc_neural_level = (ctl_level == AKB_LVL_NEURAL) || (ctl_level == AKB_LVL_LOOP);
  wire [AKB_KEY_W-1:0] sc_key_p1 = pipe_hart_p1 ? ctl_key1 : ctl_key0;
  wire [AKB_LANES-1:0] sc_read_p1 = pipe_valid_p1 & {AKB_LANES{~pipe_blank_p1 & sc_neural_level}};

  wire [AKB_LANES*ROW_W-1:0] sc_bias_row_p1;
  wire [AKB_LANES-1:0] sc_half_p1;

  genvar lane;

  generate
    for (lane = 0; lane < AKB_LANES; lane = lane + 1) begin : g_lane_p1
      wire [AKB_PC_W-1:0] sc_pc = pipe_pc_p1[lane*AKB_PC_W+:AKB_PC_W];

      assign sc_bias_row_p1[lane*ROW_W+:ROW_W] = akb_w2d_row(sc_pc, sc_key_p1, pipe_hart_p1);
      assign sc_half_p1[lane] = sc_pc[AKB_OFF_W];
    end
  endgenerate

  // Half h takes the word of the block whose PC lies in it. The two blocks
  // of a pair always lie in different halves.
  wire [HALVES-1:0] sc_half_read_p1;
  wire [HALVES*WORD_W-1:0] sc_bias_word_p1;
  wire [HALVES*WORD_W-1:0] sc_short_word_p1;
  wire [HALVES*WORD_W-1:0] sc_long_word_p1;

  genvar half;

  generate
    for (half = 0; half < HALVES; half = half + 1) begin : g_half_p1
      localparam [0:0] HALF_BIT = half;

      wire [AKB_LANES-1:0] sc_in_half = {sc_half_p1[1] == HALF_BIT, sc_half_p1[0] == HALF_BIT};
      wire sc_lane = sc_read_p1[1] & sc_in_half[1];

      assign sc_half_read_p1[half] = |(sc_read_p1 & sc_in_half);
      assign sc_bias_word_p1[half*WORD_W+:WORD_W] = sc_bias_row_p1[sc_lane*ROW_W+1+:WORD_W];
      assign sc_short_word_p1[half*WORD_W+:WORD_W] = hist_sc_short_p1[sc_lane*ROW_W+1+:WORD_W];
      assign sc_long_word_p1[half*WORD_W+:WORD_W] = hist_sc_long_p1[sc_lane*ROW_W+1+:WORD_W];
    end
  endgenerate

  // The half bits of the short and long rows repeat the block's PC bit
  wire [AKB_LANES-1:0] sc_unused_short_half = {hist_sc_short_p1[ROW_W], hist_sc_short_p1[0]};
  wire [AKB_LANES-1:0] sc_unused_long_half = {hist_sc_long_p1[ROW_W], hist_sc_long_p1[0]};

  // ===========================================================================
  // Tables
  // ===========================================================================

  wire [HALVES*BIAS_BITS-1:0] sc_bias_half_rdata;
  wire [HALVES*HIST_BITS-1:0] sc_short_half_rdata;
  wire [HALVES*HIST_BITS-1:0] sc_long_half_rdata;

  akb_sc_table #(
      .WIDTH(BIAS_BITS)
  ) u_bias (
      .clk_tables     (clk_tables),
      .rst_n          (rst_n),
      .ctl_sweep      (ctl_sweep),
      .ctl_sweep_row  (ctl_sweep_row[WORD_W-1:0]),
      .bfn_wread_p1   (bfn_wread_p1),
      .bfn_rd1_grant  (bfn_rd1_grant),
      .sc_pred_read_p1(sc_half_read_p1),
      .sc_pred_word_p1(sc_bias_word_p1),
      .trn_sc_rvalid  (trn_sc_rvalid),
      .trn_sc_row     (trn_sc_bias_row),
      .trn_sc_we      (trn_sc_we),
      .trn_sc_wrow    (trn_sc_wbias_row),
      .trn_sc_wdata   (trn_sc_bias_wdata),
      .sc_half_rdata  (sc_bias_half_rdata),
      .sc_rdata_tr    (sc_bias_rdata_tr)
  );

  akb_sc_table #(
      .WIDTH(HIST_BITS)
  ) u_short (
      .clk_tables     (clk_tables),
      .rst_n          (rst_n),
      .ctl_sweep      (ctl_sweep),
      .ctl_sweep_row  (ctl_sweep_row[WORD_W-1:0]),
      .bfn_wread_p1   (bfn_wread_p1),
      .bfn_rd1_grant  (bfn_rd1_grant),
      .sc_pred_read_p1(sc_half_read_p1),
      .sc_pred_word_p1(sc_short_word_p1),
      .trn_sc_rvalid  (trn_sc_rvalid),
      .trn_sc_row     (trn_sc_short_row),
      .trn_sc_we      (trn_sc_we),
      .trn_sc_wrow    (trn_sc_wshort_row),
      .trn_sc_wdata   (trn_sc_short_wdata),
      .sc_half_rdata  (sc_short_half_rdata),
      .sc_rdata_tr    (sc_short_rdata_tr)
  );

  akb_sc_table #(
      .WIDTH(HIST_BITS)
  ) u_long (
      .clk_tables     (clk_tables),
      .rst_n          (rst_n),
      .ctl_sweep      (ctl_sweep),
      .ctl_sweep_row  (ctl_sweep_row[WORD_W-1:0]),
      .bfn_wread_p1   (bfn_wread_p1),
      .bfn_rd1_grant  (bfn_rd1_grant),
      .sc_pred_read_p1(sc_half_read_p1),
      .sc_pred_word_p1(sc_long_word_p1),
      .trn_sc_rvalid  (trn_sc_rvalid),
      .trn_sc_row     (trn_sc_long_row),
      .trn_sc_we      (trn_sc_we),
      .trn_sc_wrow    (trn_sc_wlong_row),
      .trn_sc_wdata   (trn_sc_long_wdata),
      .sc_half_rdata  (sc_long_half_rdata),
      .sc_rdata_tr    (sc_long_rdata_tr)
  );

  // ===========================================================================
  // P2 sums and compares
  // ===========================================================================
  // The rows reach P2 from the array reads of the registered P1 rows. Only
  // the half of each block is held.

  reg [AKB_LANES-1:0] sc_half_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_half_p2 <= {AKB_LANES{1'b0}};
    end else if (sc_read_p1[0]) begin
      sc_half_p2 <= sc_half_p1;
    end
  end

  reg [AKB_SC_THETA_W-1:0] sc_theta_q;
  reg [   AKB_SC_TC_W-1:0] sc_tc_q;

  wire [BITS_P3-1:0] sc_sign_p2;
  wire [BITS_P3-1:0] sc_conf_p2;

  genvar slot;
  genvar dir;

  generate
    for (lane = 0; lane < AKB_LANES; lane = lane + 1) begin : g_lane_p2
      wire [BIAS_BITS-1:0] sc_bias = sc_bias_half_rdata[sc_half_p2[lane]*BIAS_BITS+:BIAS_BITS];
      wire [HIST_BITS-1:0] sc_short = sc_short_half_rdata[sc_half_p2[lane]*HIST_BITS+:HIST_BITS];
      wire [HIST_BITS-1:0] sc_long = sc_long_half_rdata[sc_half_p2[lane]*HIST_BITS+:HIST_BITS];

      for (slot = 0; slot < AKB_SLOTS; slot = slot + 1) begin : g_slot
        for (dir = 0; dir < DIRS; dir = dir + 1) begin : g_dir
          localparam integer BIT_ID = lane * AKB_SLOTS * DIRS + slot * DIRS + dir;

          wire [CTR_W-1:0] sc_bias_ctr = sc_bias[slot*2*CTR_W+dir*CTR_W+:CTR_W];
          wire [CTR_W-1:0] sc_short_ctr = sc_short[slot*CTR_W+:CTR_W];
          wire [CTR_W-1:0] sc_long_ctr = sc_long[slot*CTR_W+:CTR_W];
          wire [TOTAL_W-1:0] sc_bias_term = {{EXT_W{sc_bias_ctr[CTR_W-1]}}, sc_bias_ctr};
          wire [TOTAL_W-1:0] sc_short_term = {{EXT_W{sc_short_ctr[CTR_W-1]}}, sc_short_ctr};
          wire [TOTAL_W-1:0] sc_long_term = {{EXT_W{sc_long_ctr[CTR_W-1]}}, sc_long_ctr};

          // S = 2 (bias + short + long) + 3, odd and never zero
          wire [TOTAL_W-1:0] sc_total = sc_bias_term + sc_short_term + sc_long_term;
          wire [SUM_W-1:0] sc_sum = {sc_total, 1'b1} + {{(SUM_W - 2) {1'b0}}, 2'd2};
          wire [TOTAL_W-1:0] sc_magnitude = sc_sum[SUM_W-1] ? -sc_sum[TOTAL_W-1:0] :
                                                              sc_sum[TOTAL_W-1:0];

          assign sc_sign_p2[BIT_ID] = ~sc_sum[SUM_W-1];
          assign sc_conf_p2[BIT_ID] = (sc_magnitude >= sc_theta_q);
        end
      end
    end
  endgenerate

  reg [BITS_P3-1:0] sc_sign_p3_q;
  reg [BITS_P3-1:0] sc_conf_p3_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_sign_p3_q <= {BITS_P3{1'b0}};
      sc_conf_p3_q <= {BITS_P3{1'b0}};
    end else begin
      sc_sign_p3_q <= sc_sign_p2;
      sc_conf_p3_q <= sc_conf_p2;
    end
  end

  assign sc_sign_p3 = sc_sign_p3_q;
  assign sc_conf_p3 = sc_conf_p3_q;

  // ===========================================================================
  // SC threshold and training count
  // ===========================================================================
  // Both are held at their reset values for the whole sweep, which leaves the
  // same state as a clear at its start because no job runs during a sweep.

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_theta_q <= THETA_RESET;
      sc_tc_q    <= {AKB_SC_TC_W{1'b0}};
    end else if (ctl_sweep) begin
      sc_theta_q <= THETA_RESET;
      sc_tc_q    <= {AKB_SC_TC_W{1'b0}};
    end else if (trn_sc_theta_we) begin
      sc_theta_q <= trn_sc_theta;
      sc_tc_q    <= trn_sc_tc;
    end
  end

  assign sc_theta = sc_theta_q;
  assign sc_tc    = sc_tc_q;

endmodule
