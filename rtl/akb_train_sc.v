// =============================================================================
// akb_train_sc.v
// Corrector counter steps and threshold of a commit
// =============================================================================

module akb_train_sc (
    // Work of the oldest job, lane-major per slot
    input wire [3:0] trn_sc_train,
    input wire [3:0] trn_sc_wrong,
    input wire [3:0] trn_sc_dir,
    input wire [3:0] trn_sc_taken,

    // Rows of the job, from its own registers and as they arrive
    input wire        trn_sc_held,
    input wire [95:0] trn_sc_rows_q,
    input wire [95:0] trn_sc_rows_live,

    // Threshold and count of the commit cycle
    input wire [7:0] sc_theta,
    input wire [5:0] sc_tc,

    output wire [47:0] trn_sc_bias_new,
    output wire [23:0] trn_sc_short_new,
    output wire [23:0] trn_sc_long_new,
    output wire [ 7:0] trn_sc_theta_new,
    output wire [ 5:0] trn_sc_tc_new
);

  // Shared definitions, not all of which are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "akb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Layout
  // ===========================================================================
  localparam integer CTR_W = AKB_SC_CTR_W;
  localparam integer BIAS_W = AKB_SC_BIAS_BITS;
  localparam integer HIST_W = AKB_SC_HIST_BITS;
  localparam integer ROWS_W = 2 * BIAS_W + 4 * HIST_W;
  localparam integer SHORT_LSB = 2 * BIAS_W;
  localparam integer LONG_LSB = 2 * BIAS_W + 2 * HIST_W;
  localparam [CTR_W-1:0] CTR_MAX = 6'sd31;
  localparam [CTR_W-1:0] CTR_MIN = -6'sd32;
  localparam [AKB_SC_THETA_W-1:0] THETA_MAX = 8'd255;
  localparam signed [AKB_SC_TC_W:0] TC_RISE = 7'sd31;
  localparam signed [AKB_SC_TC_W:0] TC_FALL = -7'sd32;

  integer slot;
  integer later;

  // Saturating step of one counter
  function [CTR_W-1:0] trn_ctr_step;
    input [CTR_W-1:0] counter;
    input up;
    begin
      if (up) begin
        trn_ctr_step = (counter == CTR_MAX) ? counter : counter + 1'b1;
      end else begin
        trn_ctr_step = (counter == CTR_MIN) ? counter : counter - 1'b1;
      end
    end
  endfunction

  // ===========================================================================
  // Counter steps
  // ===========================================================================
  // No two training slots of a job share a counter, so every step starts
  // from the row as read. Both sources are stepped and the one the job holds
  // is picked last, so that the arrival of the read data passes one step.
  wire [ROWS_W-1:0] trn_rows_held;
  wire [ROWS_W-1:0] trn_rows_live;

  genvar lane;
  genvar slot_n;
  genvar dir_n;
  generate
    for (lane = 0; lane < AKB_LANES; lane = lane + 1) begin : g_lane
      for (slot_n = 0; slot_n < AKB_SLOTS; slot_n = slot_n + 1) begin : g_slot
        localparam integer SLOT = lane * AKB_SLOTS + slot_n;
        localparam integer BIAS_LSB = lane * BIAS_W + slot_n * 2 * CTR_W;
        localparam integer HIST_LSB = lane * HIST_W + slot_n * CTR_W;

        wire trn_up = trn_sc_taken[SLOT];

        for (dir_n = 0; dir_n < 2; dir_n = dir_n + 1) begin : g_dir
          localparam integer LSB = BIAS_LSB + dir_n * CTR_W;
          wire trn_go = trn_sc_train[SLOT] & (trn_sc_dir[SLOT] == dir_n[0]);

          assign trn_rows_held[LSB+:CTR_W] = trn_go ? trn_ctr_step(
              trn_sc_rows_q[LSB+:CTR_W], trn_up
          ) : trn_sc_rows_q[LSB+:CTR_W];
          assign trn_rows_live[LSB+:CTR_W] = trn_go ? trn_ctr_step(
              trn_sc_rows_live[LSB+:CTR_W], trn_up
          ) : trn_sc_rows_live[LSB+:CTR_W];
        end

        localparam integer SHORT = SHORT_LSB + HIST_LSB;
        localparam integer LONG = LONG_LSB + HIST_LSB;
        wire trn_go_hist = trn_sc_train[SLOT];

        assign trn_rows_held[SHORT+:CTR_W] = trn_go_hist ? trn_ctr_step(
            trn_sc_rows_q[SHORT+:CTR_W], trn_up
        ) : trn_sc_rows_q[SHORT+:CTR_W];
        assign trn_rows_live[SHORT+:CTR_W] = trn_go_hist ? trn_ctr_step(
            trn_sc_rows_live[SHORT+:CTR_W], trn_up
        ) : trn_sc_rows_live[SHORT+:CTR_W];
        assign trn_rows_held[LONG+:CTR_W] = trn_go_hist ? trn_ctr_step(
            trn_sc_rows_q[LONG+:CTR_W], trn_up
        ) : trn_sc_rows_q[LONG+:CTR_W];
        assign trn_rows_live[LONG+:CTR_W] = trn_go_hist ? trn_ctr_step(
            trn_sc_rows_live[LONG+:CTR_W], trn_up
        ) : trn_sc_rows_live[LONG+:CTR_W];
      end
    end
  endgenerate

  wire [ROWS_W-1:0] trn_rows_new = trn_sc_held ? trn_rows_held : trn_rows_live;

  assign trn_sc_bias_new  = trn_rows_new[0+:2*BIAS_W];
  assign trn_sc_short_new = trn_rows_new[SHORT_LSB+:2*HIST_W];
  assign trn_sc_long_new  = trn_rows_new[LONG_LSB+:2*HIST_W];

  // ===========================================================================
  // Threshold, A slot 0 to B slot 1
  // ===========================================================================
  // As for the neural threshold, a count that meets a limit clears and the
  // steps left cannot meet one again, so only the first step that meets a
  // limit counts, and each step compares the count with a limit moved by the
  // job's earlier steps.
  reg signed [               3:0] trn_tc_before  [0:3];
  reg signed [               3:0] trn_tc_after   [0:3];
  reg        [               3:0] trn_tc_rise;
  reg        [               3:0] trn_tc_fall;
  reg                             trn_theta_up;
  reg                             trn_theta_down;
  reg signed [               3:0] trn_tc_rest;
  reg                             trn_tc_met;
  reg        [AKB_SC_THETA_W-1:0] trn_theta_next;
  reg signed [   AKB_SC_TC_W-1:0] trn_tc_next;
  reg signed [     AKB_SC_TC_W:0] trn_tc_wide;
  reg signed [               3:0] trn_tc_sum;

  always @* begin
    trn_tc_wide = {sc_tc[AKB_SC_TC_W-1], sc_tc};
    trn_tc_sum  = 4'sd0;
    for (slot = 0; slot < 4; slot = slot + 1) begin
      trn_tc_before[slot] = trn_tc_sum;
      if (trn_sc_train[slot]) begin
        trn_tc_sum = trn_sc_wrong[slot] ? trn_tc_sum + 4'sd1 : trn_tc_sum - 4'sd1;
      end
      trn_tc_rise[slot] = trn_sc_train[slot] && trn_sc_wrong[slot]
                        && (trn_tc_wide >= TC_RISE - 7'sd1 - $signed({{3{trn_tc_before[slot][3]}},
                                                                      trn_tc_before[slot]}));
      trn_tc_fall[slot] = trn_sc_train[slot] && !trn_sc_wrong[slot]
                        && (trn_tc_wide <= TC_FALL + 7'sd1 - $signed({{3{trn_tc_before[slot][3]}},
                                                                      trn_tc_before[slot]}));
    end
    for (slot = 0; slot < 4; slot = slot + 1) begin
      trn_tc_after[slot] = 4'sd0;
      for (later = slot + 1; later < 4; later = later + 1) begin
        if (trn_sc_train[later]) begin
          trn_tc_after[slot] = trn_sc_wrong[later] ? trn_tc_after[slot] + 4'sd1
                                                   : trn_tc_after[slot] - 4'sd1;
        end
      end
    end

    // First step that meets a limit
    trn_theta_up   = 1'b0;
    trn_theta_down = 1'b0;
    trn_tc_met     = 1'b0;
    trn_tc_rest    = 4'sd0;
    for (slot = 3; slot >= 0; slot = slot - 1) begin
      if (trn_tc_rise[slot] || trn_tc_fall[slot]) begin
        trn_theta_up   = trn_tc_rise[slot];
        trn_theta_down = trn_tc_fall[slot];
        trn_tc_met     = 1'b1;
        trn_tc_rest    = trn_tc_after[slot];
      end
    end

    trn_tc_next = trn_tc_met ? {{(AKB_SC_TC_W - 4) {trn_tc_rest[3]}}, trn_tc_rest}
                             : sc_tc + {{(AKB_SC_TC_W - 4) {trn_tc_sum[3]}}, trn_tc_sum};
    trn_theta_next = sc_theta;
    if (trn_theta_up && (sc_theta != THETA_MAX)) begin
      trn_theta_next = sc_theta + 1'b1;
    end
    if (trn_theta_down && (sc_theta != {AKB_SC_THETA_W{1'b0}})) begin
      trn_theta_next = sc_theta - 1'b1;
    end
  end

  assign trn_sc_theta_new = trn_theta_next;
  assign trn_sc_tc_new    = trn_tc_next;

endmodule
