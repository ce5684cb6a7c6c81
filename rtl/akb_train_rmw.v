// =============================================================================
// akb_train_rmw.v
// Status and weight read-modify-write and job commit
// =============================================================================

module akb_train_rmw #(
    parameter integer RS_DEPTH = 36
) (
    input wire clk,
    input wire rst_n,

    // Window from the update buffer
    input  wire                      trn_a_valid,
    input  wire [               1:0] trn_a_need,
    // The loop fields and the hart come from the loop register
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [8*RS_DEPTH+710-1:0] trn_a_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [             182:0] trn_a_loop,
    input  wire                      trn_b_valid,
    // Only the read rows and read needs of the second job are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [8*RS_DEPTH+710-1:0] trn_b_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                      trn_a_pop,
    input  wire                      trn_b_pop,
    output wire                      trn_commit,
    output wire                      trn_a_wait,
    input  wire                      trn_a_pop_new,
    input  wire                      trn_b_pop_new,
    output wire [               1:0] trn_a_got_keep,
    output wire [               1:0] trn_a_got_new,

    // Threshold and count of the commit cycle
    input wire [7:0] bfn_theta,
    input wire [5:0] bfn_tc,
    input wire [7:0] sc_theta,
    input wire [5:0] sc_tc,

    // Read ports, data one cycle after the grant
    input  wire                   bfn_rd0_grant,
    input  wire [           63:0] bfn_bst_rdata_tr,
    input  wire                   bfn_rd1_grant,
    input  wire [          335:0] bfn_w2d_rdata_tr,
    input  wire [RS_DEPTH*56-1:0] bfn_w1d_rdata_tr,
    input  wire [           47:0] sc_bias_rdata_tr,
    input  wire [           23:0] sc_short_rdata_tr,
    input  wire [           23:0] sc_long_rdata_tr,
    output wire                   trn_bfn_rd0_valid,
    output wire [            1:0] trn_bfn_bst_rvalid,
    output wire [           15:0] trn_bfn_bst_row,
    output wire                   trn_bfn_rd1_valid,
    output wire [            1:0] trn_bfn_w2d_rvalid,
    output wire [           15:0] trn_bfn_w2d_row,
    output wire [ RS_DEPTH*6-1:0] trn_bfn_w1d_word,
    output wire [            1:0] trn_sc_rvalid,
    output wire [           15:0] trn_sc_bias_row,
    output wire [           15:0] trn_sc_short_row,
    output wire [           15:0] trn_sc_long_row,

    // Commit writes
    output wire [            1:0] trn_bfn_bst_we,
    output wire [           15:0] trn_bfn_bst_wrow,
    output wire [           63:0] trn_bfn_bst_wdata,
    output wire [           63:0] trn_bfn_bst_wmask,
    output wire [            1:0] trn_bfn_w2d_we,
    output wire [           15:0] trn_bfn_w2d_wrow,
    output wire [          335:0] trn_bfn_w2d_wdata,
    output wire [   RS_DEPTH-1:0] trn_bfn_w1d_we,
    output wire [ RS_DEPTH*6-1:0] trn_bfn_w1d_wword,
    output wire [RS_DEPTH*56-1:0] trn_bfn_w1d_wdata,
    output wire [ RS_DEPTH*4-1:0] trn_bfn_w1d_wmask,
    output wire                   trn_bfn_theta_we,
    output wire [            7:0] trn_bfn_theta,
    output wire [            5:0] trn_bfn_tc,
    output wire [            1:0] trn_sc_we,
    output wire [           15:0] trn_sc_wbias_row,
    output wire [           15:0] trn_sc_wshort_row,
    output wire [           15:0] trn_sc_wlong_row,
    output wire [           47:0] trn_sc_bias_wdata,
    output wire [           23:0] trn_sc_short_wdata,
    output wire [           23:0] trn_sc_long_wdata,
    output wire                   trn_sc_theta_we,
    output wire [            7:0] trn_sc_theta,
    output wire [            5:0] trn_sc_tc,
    output wire                   trn_loop_valid,
    output wire                   trn_loop_hart,
    output wire [            3:0] trn_loop_slot_valid,
    output wire [          187:0] trn_loop_pc,
    output wire [            3:0] trn_loop_taken,
    output wire [            3:0] trn_loop_hit,
    output wire [           23:0] trn_loop_id,
    output wire [           39:0] trn_loop_cnt,
    output wire [            3:0] trn_loop_alloc
);

  // Shared definitions, not all of which are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "akb_defs.vh"
  `include "akb_train_job.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PC_W = AKB_PC_W;
  localparam integer TO_LANE_W = AKB_TO_LANE_W;
  localparam integer W_W = AKB_W_W;
  localparam integer TL_W = AKB_TL_W;
  localparam integer BST_W = AKB_BST_ROW_BITS;
  localparam integer W2D_W = AKB_W2D_ROW_BITS;
  localparam integer ROW_W = AKB_W1D_ROW_BITS;
  localparam integer WORD_W = 4 * ROW_W;
  localparam integer WIDX_W = AKB_W1D_WORD_W;
  localparam integer ROW0_W = 2 * BST_W;
  localparam integer W1D_W = RS_DEPTH * WORD_W;
  localparam integer SC_BIAS_W = 2 * AKB_SC_BIAS_BITS;
  localparam integer SC_HIST_W = 2 * AKB_SC_HIST_BITS;
  localparam integer SC_W = SC_BIAS_W + 2 * SC_HIST_W;
  localparam integer SC_LSB = 2 * W2D_W + W1D_W;
  localparam integer SC_SHORT_LSB = SC_LSB + SC_BIAS_W;
  localparam integer SC_LONG_LSB = SC_SHORT_LSB + SC_HIST_W;
  localparam integer ROW1_W = SC_LSB + SC_W;
  localparam integer SC_ROW_W = AKB_SC_ROW_W;
  localparam integer SLOT2D_W = AKB_W2D_TERMS * W_W;
  localparam [W_W-1:0] W_MAX = 7'sd63;
  localparam [W_W-1:0] W_MIN = -7'sd64;
  localparam [AKB_THETA_W-1:0] THETA_MAX = 8'd255;
  localparam signed [AKB_TC_W:0] TC_RISE = 7'sd31;
  localparam signed [AKB_TC_W:0] TC_FALL = -7'sd32;

  integer term;
  integer slot;
  integer depth;
  integer source;
  integer lane;
  integer set;
  integer row;

  // Saturating step of one weight
  function [W_W-1:0] trn_w_step;
    input [W_W-1:0] weight;
    input up;
    begin
      if (up) begin
        trn_w_step = (weight == W_MAX) ? weight : weight + 1'b1;
      end else begin
        trn_w_step = (weight == W_MIN) ? weight : weight - 1'b1;
      end
    end
  endfunction

  // A's step and then B's step on one weight, as one add of -2 to +2. When the
  // two steps differ in direction, a weight at A's limit ends one off it.
  // Two saturating steps in series missed the clock on the 1D write data.
  function [W_W-1:0] trn_w_pair;
    input [W_W-1:0] weight;
    input step_a;
    input up_a;
    input step_b;
    input up_b;
    reg signed [  2:0] delta;
    reg signed [W_W:0] sum;
    begin
      delta = (step_a ? (up_a ? 3'sd1 : -3'sd1) : 3'sd0) + (step_b ? (up_b ? 3'sd1 : -3'sd1) : 3'sd0);
      sum = $signed({weight[W_W-1], weight}) + $signed({{(W_W - 2) {delta[2]}}, delta});
      if (sum > $signed({1'b0, W_MAX})) begin
        trn_w_pair = W_MAX;
      end else if (sum < $signed({1'b1, W_MIN})) begin
        trn_w_pair = W_MIN;
      end else begin
        trn_w_pair = sum[W_W-1:0];
      end
      if (step_a && step_b && up_a && !up_b && (weight == W_MAX)) begin
        trn_w_pair = W_MAX - 1'b1;
      end
      if (step_a && step_b && !up_a && up_b && (weight == W_MIN)) begin
        trn_w_pair = W_MIN + 1'b1;
      end
    end
  endfunction

  // ===========================================================================
  // Window jobs
  // ===========================================================================
  wire [TL_W-1:0] trn_a_lane[0:1];
  wire [TL_W-1:0] trn_b_lane[0:1];

  assign trn_a_lane[0] = trn_a_job[0+:TL_W];
  assign trn_a_lane[1] = trn_a_job[TL_W+:TL_W];
  assign trn_b_lane[0] = trn_b_job[0+:TL_W];
  assign trn_b_lane[1] = trn_b_job[TL_W+:TL_W];

  wire trn_a_need0 = trn_a_need[0];
  wire trn_a_need1 = trn_a_need[1];
  wire trn_b_need0 = trn_b_job[AKB_TJ_NEED0_BIT];
  wire trn_b_need1 = trn_b_job[AKB_TJ_NEED1_BIT];

  wire [1:0] trn_a_rvalid0 = {trn_a_lane[1][AKB_TL_NEED0_BIT], trn_a_lane[0][AKB_TL_NEED0_BIT]};
  wire [1:0] trn_a_rvalid1 = {trn_a_lane[1][AKB_TL_NEED1_BIT], trn_a_lane[0][AKB_TL_NEED1_BIT]};
  wire [1:0] trn_b_rvalid0 = {trn_b_lane[1][AKB_TL_NEED0_BIT], trn_b_lane[0][AKB_TL_NEED0_BIT]};
  wire [1:0] trn_b_rvalid1 = {trn_b_lane[1][AKB_TL_NEED1_BIT], trn_b_lane[0][AKB_TL_NEED1_BIT]};

  wire [15:0] trn_a_bst_row = {
    trn_a_lane[1][AKB_TL_BST_ROW_LSB+:8], trn_a_lane[0][AKB_TL_BST_ROW_LSB+:8]
  };
  wire [15:0] trn_b_bst_row = {
    trn_b_lane[1][AKB_TL_BST_ROW_LSB+:8], trn_b_lane[0][AKB_TL_BST_ROW_LSB+:8]
  };
  wire [15:0] trn_a_w2d_row = {
    trn_a_lane[1][AKB_TL_W2D_ROW_LSB+:8], trn_a_lane[0][AKB_TL_W2D_ROW_LSB+:8]
  };
  wire [15:0] trn_b_w2d_row = {
    trn_b_lane[1][AKB_TL_W2D_ROW_LSB+:8], trn_b_lane[0][AKB_TL_W2D_ROW_LSB+:8]
  };
  wire [15:0] trn_a_sc_short_row = {
    trn_a_lane[1][AKB_TL_SC_SHORT_LSB+:SC_ROW_W], trn_a_lane[0][AKB_TL_SC_SHORT_LSB+:SC_ROW_W]
  };
  wire [15:0] trn_b_sc_short_row = {
    trn_b_lane[1][AKB_TL_SC_SHORT_LSB+:SC_ROW_W], trn_b_lane[0][AKB_TL_SC_SHORT_LSB+:SC_ROW_W]
  };
  wire [15:0] trn_a_sc_long_row = {
    trn_a_lane[1][AKB_TL_SC_LONG_LSB+:SC_ROW_W], trn_a_lane[0][AKB_TL_SC_LONG_LSB+:SC_ROW_W]
  };
  wire [15:0] trn_b_sc_long_row = {
    trn_b_lane[1][AKB_TL_SC_LONG_LSB+:SC_ROW_W], trn_b_lane[0][AKB_TL_SC_LONG_LSB+:SC_ROW_W]
  };
  wire [1:0] trn_a_sc_lanes = {
    |trn_a_lane[1][AKB_TL_SC_TRAIN_LSB+:2], |trn_a_lane[0][AKB_TL_SC_TRAIN_LSB+:2]
  };
  wire [1:0] trn_b_sc_lanes = {
    |trn_b_lane[1][AKB_TL_SC_TRAIN_LSB+:2], |trn_b_lane[0][AKB_TL_SC_TRAIN_LSB+:2]
  };
  wire [RS_DEPTH*WIDX_W-1:0] trn_a_w1d_word = trn_a_job[AKB_TJ_W1D_WORD_LSB+:RS_DEPTH*WIDX_W];
  wire [RS_DEPTH*WIDX_W-1:0] trn_b_w1d_word = trn_b_job[AKB_TJ_W1D_WORD_LSB+:RS_DEPTH*WIDX_W];

  // ===========================================================================
  // Read data sets
  // ===========================================================================
  // Port 0 brings the status rows and port 1 the corrector rows above the 2D
  // rows above the 1D words.
  // Two register sets hold the read data of the window. trn_wsel_q names the
  // set of the oldest job; the sets swap roles when that job leaves.
  reg trn_wsel_q;
  reg [1:0] trn_has0_q;
  reg [1:0] trn_has1_q;
  reg [ROW0_W-1:0] trn_row0_q[0:1];
  reg [ROW1_W-1:0] trn_row1_q[0:1];
  reg trn_fly0_q;
  reg trn_fly0_set_q;
  reg trn_fly1_q;
  reg trn_fly1_set_q;

  wire trn_set_a = trn_wsel_q;
  wire trn_set_b = ~trn_wsel_q;

  wire [1:0] trn_arr0 = {trn_fly0_q & trn_fly0_set_q, trn_fly0_q & ~trn_fly0_set_q};
  wire [1:0] trn_arr1 = {trn_fly1_q & trn_fly1_set_q, trn_fly1_q & ~trn_fly1_set_q};

  wire [ROW0_W-1:0] trn_live0 = bfn_bst_rdata_tr;
  wire [ROW1_W-1:0] trn_live1 = {
    sc_long_rdata_tr, sc_short_rdata_tr, sc_bias_rdata_tr, bfn_w2d_rdata_tr, bfn_w1d_rdata_tr
  };

  wire trn_a_got0 = trn_has0_q[trn_set_a] | trn_arr0[trn_set_a];
  wire trn_a_got1 = trn_has1_q[trn_set_a] | trn_arr1[trn_set_a];
  wire trn_b_got0 = trn_has0_q[trn_set_b] | trn_arr0[trn_set_b];
  wire trn_b_got1 = trn_has1_q[trn_set_b] | trn_arr1[trn_set_b];

  wire [ROW0_W-1:0] trn_a_row0 = trn_has0_q[trn_set_a] ? trn_row0_q[trn_set_a] : trn_live0;
  wire [SC_LSB-1:0] trn_a_row1 = trn_has1_q[trn_set_a] ? trn_row1_q[trn_set_a][0+:SC_LSB]
                                                       : trn_live1[0+:SC_LSB];

  // ===========================================================================
  // Read requests
  // ===========================================================================
  wire trn_a_req0 = trn_a_valid & trn_a_need0 & ~trn_a_got0;
  wire trn_a_req1 = trn_a_valid & trn_a_need1 & ~trn_a_got1;
  wire trn_b_req0 = trn_b_valid & trn_b_need0 & ~trn_b_got0;
  wire trn_b_req1 = trn_b_valid & trn_b_need1 & ~trn_b_got1;

  assign trn_bfn_rd0_valid  = trn_a_req0 | trn_b_req0;
  assign trn_bfn_bst_rvalid = trn_a_req0 ? trn_a_rvalid0 : (trn_b_req0 ? trn_b_rvalid0 : 2'b00);
  assign trn_bfn_bst_row    = trn_a_req0 ? trn_a_bst_row : trn_b_bst_row;
  assign trn_bfn_rd1_valid  = trn_a_req1 | trn_b_req1;
  assign trn_bfn_w2d_rvalid = trn_a_req1 ? trn_a_rvalid1 : (trn_b_req1 ? trn_b_rvalid1 : 2'b00);
  assign trn_bfn_w2d_row    = trn_a_req1 ? trn_a_w2d_row : trn_b_w2d_row;
  assign trn_bfn_w1d_word   = trn_a_req1 ? trn_a_w1d_word : trn_b_w1d_word;
  assign trn_sc_rvalid      = trn_a_req1 ? trn_a_sc_lanes : (trn_b_req1 ? trn_b_sc_lanes : 2'b00);
  assign trn_sc_bias_row    = trn_a_req1 ? trn_a_w2d_row : trn_b_w2d_row;
  assign trn_sc_short_row   = trn_a_req1 ? trn_a_sc_short_row : trn_b_sc_short_row;
  assign trn_sc_long_row    = trn_a_req1 ? trn_a_sc_long_row : trn_b_sc_long_row;

  // The oldest job still waits for a read that was not granted before this
  // cycle. Only the bound checker reads it, because the level leaves from a
  // register loaded with the next read flags.
  assign trn_a_wait         = trn_a_req0 | trn_a_req1;

  wire trn_rd0_set = trn_a_req0 ? trn_set_a : trn_set_b;
  wire trn_rd1_set = trn_a_req1 ? trn_set_a : trn_set_b;

  // ===========================================================================
  // Commit
  // ===========================================================================
  assign trn_commit = trn_a_valid & (~trn_a_need0 | trn_a_got0) & (~trn_a_need1 | trn_a_got1);

  wire [W1D_W-1:0] trn_a_w1d = trn_a_row1[0+:W1D_W];
  wire [RS_DEPTH-1:0] trn_a_rs_valid = trn_a_job[AKB_TJ_RS_VALID_LSB+:RS_DEPTH];
  wire [RS_DEPTH-1:0] trn_a_rs_out = trn_a_job[AKB_TJ_RS_OUT_LSB+:RS_DEPTH];

  // Work of both lanes, lane-major per slot
  reg [5:0] trn_src;
  reg [23:0] trn_off;
  reg [5:0] trn_taken;
  reg [3:0] trn_train;
  reg [3:0] trn_wrong;
  reg [2*AKB_UNFILT_W-1:0] trn_ghist;
  reg [2*AKB_W1D_LANE_W-1:0] trn_w1d_lane;
  reg [3:0] trn_sc_train;
  reg [3:0] trn_sc_wrong;
  reg [3:0] trn_sc_dir;

  always @* begin
    for (lane = 0; lane < AKB_LANES; lane = lane + 1) begin
      trn_src[lane*3+:3] = trn_a_lane[lane][AKB_TL_SRC_LSB+:3];
      trn_off[lane*12+:12] = trn_a_lane[lane][AKB_TL_OFF_LSB+:12];
      trn_taken[lane*3+:3] = trn_a_lane[lane][AKB_TL_TAKEN_LSB+:3];
      trn_train[lane*2+:2] = trn_a_lane[lane][AKB_TL_TRAIN_LSB+:2];
      trn_wrong[lane*2+:2] = trn_a_lane[lane][AKB_TL_WRONG_LSB+:2];
      trn_ghist[lane*AKB_UNFILT_W+:AKB_UNFILT_W] = trn_a_lane[lane][AKB_TL_GHIST_LSB+:AKB_UNFILT_W];
      trn_w1d_lane[lane*AKB_W1D_LANE_W+:AKB_W1D_LANE_W] =
          trn_a_lane[lane][AKB_TL_W1D_LANE_LSB+:AKB_W1D_LANE_W];
      trn_sc_train[lane*2+:2] = trn_a_lane[lane][AKB_TL_SC_TRAIN_LSB+:2];
      trn_sc_wrong[lane*2+:2] = trn_a_lane[lane][AKB_TL_SC_WRONG_LSB+:2];
      trn_sc_dir[lane*2+:2] = trn_a_lane[lane][AKB_TL_SC_DIR_LSB+:2];
    end
  end

  // ---------------------------------------------------------------------------
  // Status rule, one row per lane
  // ---------------------------------------------------------------------------
  reg [   ROW0_W-1:0] trn_bst_new;
  reg [   ROW0_W-1:0] trn_bst_mask;
  reg [          1:0] trn_status;
  reg [AKB_OFF_W-1:0] trn_status_off;

  always @* begin
    trn_bst_new  = trn_a_row0;
    trn_bst_mask = {ROW0_W{1'b0}};
    for (lane = 0; lane < AKB_LANES; lane = lane + 1) begin
      for (source = 0; source < 3; source = source + 1) begin
        trn_status_off = trn_off[lane*12+source*AKB_OFF_W+:AKB_OFF_W];
        trn_status     = trn_bst_new[lane*BST_W+trn_status_off*2+:2];
        if (trn_src[lane*3+source]) begin
          case (trn_status)
            AKB_ST_UNSEEN:
            trn_status = trn_taken[lane*3+source] ? AKB_ST_BIASED_T : AKB_ST_BIASED_NT;
            AKB_ST_BIASED_NT: if (trn_taken[lane*3+source]) trn_status = AKB_ST_NON_BIASED;
            AKB_ST_BIASED_T: if (!trn_taken[lane*3+source]) trn_status = AKB_ST_NON_BIASED;
            default: ;
          endcase
          trn_bst_new[lane*BST_W+trn_status_off*2+:2]  = trn_status;
          trn_bst_mask[lane*BST_W+trn_status_off*2+:2] = 2'b11;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Weight rule
  // ---------------------------------------------------------------------------
  // The 1D word is shared by the pair. A's steps go before B's, so a row that
  // both blocks pick takes two steps.
  reg [   2*W2D_W-1:0] trn_w2d_new;
  reg [     W1D_W-1:0] trn_w1d_new;
  reg [RS_DEPTH*4-1:0] trn_w1d_mask;
  reg                  trn_x;
  reg [           1:0] trn_row;

  always @* begin
    trn_x       = 1'b1;
    trn_w2d_new = trn_a_row1[W1D_W+:2*W2D_W];
    for (lane = 0; lane < AKB_LANES; lane = lane + 1) begin
      for (slot = 0; slot < 2; slot = slot + 1) begin
        if (trn_train[lane*2+slot]) begin
          for (term = 0; term < AKB_W2D_TERMS; term = term + 1) begin
            trn_x = (term == 0) ? 1'b1 : trn_ghist[lane*AKB_UNFILT_W+((term>0)?term-1 : 0)];
            trn_w2d_new[lane*W2D_W+slot*SLOT2D_W+term*W_W+:W_W] =
                trn_w_step(trn_w2d_new[lane*W2D_W+slot*SLOT2D_W+term*W_W+:W_W],
                           trn_x == trn_taken[lane*3+slot]);
          end
        end
      end
    end

    trn_w1d_new  = trn_a_w1d;
    trn_w1d_mask = {RS_DEPTH * 4{1'b0}};
    for (depth = 0; depth < RS_DEPTH; depth = depth + 1) begin
      for (lane = 0; lane < AKB_LANES; lane = lane + 1) begin
        trn_row = trn_w1d_lane[lane*AKB_W1D_LANE_W+:AKB_W1D_LANE_W];
        if (|trn_train[lane*2+:2]) begin
          trn_w1d_mask[depth*4+:4] = trn_w1d_mask[depth*4+:4] | (4'b0001 << trn_row);
        end
      end
      for (row = 0; row < 4; row = row + 1) begin
        for (slot = 0; slot < 2; slot = slot + 1) begin
          trn_w1d_new[depth*WORD_W+row*ROW_W+slot*W_W+:W_W] = trn_w_pair(
            trn_a_w1d[depth*WORD_W+row*ROW_W+slot*W_W+:W_W],
            trn_train[slot] && trn_a_rs_valid[depth] && (trn_w1d_lane[1:0] == row[1:0]),
            trn_a_rs_out[depth] == trn_taken[slot],
            trn_train[2+slot] && trn_a_rs_valid[depth] && (trn_w1d_lane[3:2] == row[1:0]),
            trn_a_rs_out[depth] == trn_taken[3+slot]
          );
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Threshold rule, A slot 0 to B slot 1
  // ---------------------------------------------------------------------------
  // A training slot with the right sign was small against the threshold of
  // its creation cycle, so it counts down whatever the threshold is now.
  //
  // The four steps are not chained. A count that meets a limit clears, and
  // the at most three steps left cannot meet one again, so only the first
  // step that meets a limit counts. Each step compares the count with a
  // limit moved by the steps before it, which the job's bits give early.
  // Four chained steps missed the clock from bfn_theta.
  reg signed [            3:0] trn_tc_before  [0:3];
  reg signed [            3:0] trn_tc_after   [0:3];
  reg        [            3:0] trn_tc_rise;
  reg        [            3:0] trn_tc_fall;
  reg                          trn_theta_up;
  reg                          trn_theta_down;
  reg signed [            3:0] trn_tc_rest;
  reg                          trn_tc_met;
  reg        [AKB_THETA_W-1:0] trn_theta_new;
  reg signed [   AKB_TC_W-1:0] trn_tc_new;
  reg signed [     AKB_TC_W:0] trn_tc_wide;
  reg signed [            3:0] trn_tc_sum;
  integer                      later;

  always @* begin
    trn_tc_wide = {bfn_tc[AKB_TC_W-1], bfn_tc};
    trn_tc_sum  = 4'sd0;
    for (slot = 0; slot < 4; slot = slot + 1) begin
      trn_tc_before[slot] = trn_tc_sum;
      if (trn_train[slot]) begin
        trn_tc_sum = trn_wrong[slot] ? trn_tc_sum + 4'sd1 : trn_tc_sum - 4'sd1;
      end
      trn_tc_rise[slot] = trn_train[slot] && trn_wrong[slot]
                        && (trn_tc_wide >= TC_RISE - 7'sd1 - $signed({{3{trn_tc_before[slot][3]}},
                                                                      trn_tc_before[slot]}));
      trn_tc_fall[slot] = trn_train[slot] && !trn_wrong[slot]
                        && (trn_tc_wide <= TC_FALL + 7'sd1 - $signed({{3{trn_tc_before[slot][3]}},
                                                                      trn_tc_before[slot]}));
    end
    for (slot = 0; slot < 4; slot = slot + 1) begin
      trn_tc_after[slot] = 4'sd0;
      for (later = slot + 1; later < 4; later = later + 1) begin
        if (trn_train[later]) begin
          trn_tc_after[slot] = trn_wrong[later] ? trn_tc_after[slot] + 4'sd1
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

    trn_tc_new = trn_tc_met ? {{(AKB_TC_W - 4) {trn_tc_rest[3]}}, trn_tc_rest}
                            : bfn_tc + {{(AKB_TC_W - 4) {trn_tc_sum[3]}}, trn_tc_sum};
    trn_theta_new = bfn_theta;
    if (trn_theta_up && (bfn_theta != THETA_MAX)) begin
      trn_theta_new = bfn_theta + 1'b1;
    end
    if (trn_theta_down && (bfn_theta != {AKB_THETA_W{1'b0}})) begin
      trn_theta_new = bfn_theta - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Commit writes
  // ---------------------------------------------------------------------------
  wire       trn_any_train = |trn_train;
  wire [1:0] trn_lane_train = {|trn_train[3:2], |trn_train[1:0]};
  wire [1:0] trn_lane_src = {|trn_src[5:3], |trn_src[2:0]};

  assign trn_bfn_bst_we    = {2{trn_commit}} & trn_lane_src;
  assign trn_bfn_bst_wrow  = trn_a_bst_row;
  assign trn_bfn_bst_wdata = trn_bst_new;
  assign trn_bfn_bst_wmask = trn_bst_mask;
  assign trn_bfn_w2d_we    = {2{trn_commit}} & trn_lane_train;
  assign trn_bfn_w2d_wrow  = trn_a_w2d_row;
  assign trn_bfn_w2d_wdata = trn_w2d_new;
  assign trn_bfn_w1d_we    = {RS_DEPTH{trn_commit & trn_any_train}} & trn_a_rs_valid;
  assign trn_bfn_w1d_wword = trn_a_w1d_word;
  assign trn_bfn_w1d_wdata = trn_w1d_new;
  assign trn_bfn_w1d_wmask = trn_w1d_mask;
  assign trn_bfn_theta_we  = trn_commit & trn_any_train;
  assign trn_bfn_theta     = trn_theta_new;
  assign trn_bfn_tc        = trn_tc_new;

  // ---------------------------------------------------------------------------
  // Corrector rule
  // ---------------------------------------------------------------------------
  wire [SC_BIAS_W-1:0] trn_sc_bias_new;
  wire [SC_HIST_W-1:0] trn_sc_short_new;
  wire [SC_HIST_W-1:0] trn_sc_long_new;

  akb_train_sc u_sc (
      .trn_sc_train    (trn_sc_train),
      .trn_sc_wrong    (trn_sc_wrong),
      .trn_sc_dir      (trn_sc_dir),
      .trn_sc_taken    ({trn_taken[4:3], trn_taken[1:0]}),
      .trn_sc_held     (trn_has1_q[trn_set_a]),
      .trn_sc_rows_q   (trn_row1_q[trn_set_a][SC_LSB+:SC_W]),
      .trn_sc_rows_live(trn_live1[SC_LSB+:SC_W]),
      .sc_theta        (sc_theta),
      .sc_tc           (sc_tc),
      .trn_sc_bias_new (trn_sc_bias_new),
      .trn_sc_short_new(trn_sc_short_new),
      .trn_sc_long_new (trn_sc_long_new),
      .trn_sc_theta_new(trn_sc_theta),
      .trn_sc_tc_new   (trn_sc_tc)
  );

  assign trn_sc_we          = {2{trn_commit}} & trn_a_sc_lanes;
  assign trn_sc_wbias_row   = trn_a_w2d_row;
  assign trn_sc_wshort_row  = trn_a_sc_short_row;
  assign trn_sc_wlong_row   = trn_a_sc_long_row;
  assign trn_sc_bias_wdata  = trn_sc_bias_new;
  assign trn_sc_short_wdata = trn_sc_short_new;
  assign trn_sc_long_wdata  = trn_sc_long_new;
  assign trn_sc_theta_we    = trn_commit & (|trn_sc_train);

  // ---------------------------------------------------------------------------
  // Loop updates, A slot 0 to B slot 1
  // ---------------------------------------------------------------------------
  reg [   4*PC_W-1:0] trn_loop_pc_all;
  reg [          3:0] trn_loop_taken_all;
  reg [          3:0] trn_loop_wrong_all;
  reg [          3:0] trn_loop_sv_all;
  reg [          3:0] trn_loop_hit_all;
  reg [         23:0] trn_loop_id_all;
  reg [         39:0] trn_loop_cnt_all;
  reg [TO_LANE_W-1:0] trn_loop_lane;

  always @* begin
    for (lane = 0; lane < AKB_LANES; lane = lane + 1) begin
      trn_loop_lane = trn_a_loop[lane*TO_LANE_W+:TO_LANE_W];
      for (slot = 0; slot < 2; slot = slot + 1) begin
        trn_loop_pc_all[(lane*2+slot)*PC_W+:PC_W] = {
          trn_loop_lane[AKB_TO_PC_LSB+:PC_W-AKB_OFF_W],
          trn_loop_lane[AKB_TO_OFF_LSB+slot*AKB_OFF_W+:AKB_OFF_W]
        };
      end
      trn_loop_taken_all[lane*2+:2] = trn_loop_lane[AKB_TO_TAKEN_LSB+:2];
      trn_loop_wrong_all[lane*2+:2] = trn_loop_lane[AKB_TO_WRONG_LSB+:2];
      trn_loop_sv_all[lane*2+:2]    = trn_loop_lane[AKB_TO_SV_LSB+:2];
      trn_loop_hit_all[lane*2+:2]   = trn_loop_lane[AKB_TO_HIT_LSB+:2];
      trn_loop_id_all[lane*12+:12]  = trn_loop_lane[AKB_TO_ID_LSB+:12];
      trn_loop_cnt_all[lane*20+:20] = trn_loop_lane[AKB_TO_CNT_LSB+:20];
    end
  end

  assign trn_loop_valid      = trn_commit & (|trn_loop_sv_all);
  assign trn_loop_hart       = trn_a_loop[AKB_TO_HART_BIT];
  assign trn_loop_slot_valid = trn_loop_sv_all & {4{trn_commit}};
  assign trn_loop_pc         = trn_loop_pc_all;
  assign trn_loop_taken      = trn_loop_taken_all;
  assign trn_loop_hit        = trn_loop_hit_all;
  assign trn_loop_id         = trn_loop_id_all;
  assign trn_loop_cnt        = trn_loop_cnt_all;
  // The FTQ rewrites a corrected slot's direction, so the final direction of a
  // slot without a loop hit is taken from the sign of its recorded sum.
  assign trn_loop_alloc      = trn_loop_wrong_all;

  // ===========================================================================
  // Forwarding of the commit into the younger job's data
  // ===========================================================================
  // Rows carry the half in bit 0 and the blocks of a job sit in different
  // halves, so at most one lane of the commit meets a lane of the younger job.
  reg [ROW0_W-1:0] trn_fwd_mask0;
  reg [ROW0_W-1:0] trn_fwd_data0;
  reg [ROW1_W-1:0] trn_fwd_mask1;
  reg [ROW1_W-1:0] trn_fwd_data1;
  integer old_lane;

  always @* begin
    trn_fwd_mask0 = {ROW0_W{1'b0}};
    trn_fwd_data0 = {ROW0_W{1'b0}};
    trn_fwd_mask1 = {ROW1_W{1'b0}};
    trn_fwd_data1 = {ROW1_W{1'b0}};
    for (lane = 0; lane < AKB_LANES; lane = lane + 1) begin
      for (old_lane = 0; old_lane < AKB_LANES; old_lane = old_lane + 1) begin
        if (trn_bfn_bst_we[old_lane] && (trn_a_bst_row[old_lane*8+:8] == trn_b_bst_row[lane*8+:8])) begin
          trn_fwd_mask0[lane*BST_W+:BST_W] = trn_bst_mask[old_lane*BST_W+:BST_W];
          trn_fwd_data0[lane*BST_W+:BST_W] = trn_bst_new[old_lane*BST_W+:BST_W];
        end
        if (trn_bfn_w2d_we[old_lane] && (trn_a_w2d_row[old_lane*8+:8] == trn_b_w2d_row[lane*8+:8])) begin
          trn_fwd_mask1[W1D_W+lane*W2D_W+:W2D_W] = {W2D_W{1'b1}};
          trn_fwd_data1[W1D_W+lane*W2D_W+:W2D_W] = trn_w2d_new[old_lane*W2D_W+:W2D_W];
        end
        if (trn_sc_we[old_lane] && (trn_a_w2d_row[old_lane*8+:8] == trn_b_w2d_row[lane*8+:8])) begin
          trn_fwd_mask1[SC_LSB+lane*AKB_SC_BIAS_BITS+:AKB_SC_BIAS_BITS] = {AKB_SC_BIAS_BITS{1'b1}};
          trn_fwd_data1[SC_LSB+lane*AKB_SC_BIAS_BITS+:AKB_SC_BIAS_BITS] =
              trn_sc_bias_new[old_lane*AKB_SC_BIAS_BITS+:AKB_SC_BIAS_BITS];
        end
        if (trn_sc_we[old_lane]
            && (trn_a_sc_short_row[old_lane*8+:8] == trn_b_sc_short_row[lane*8+:8])) begin
          trn_fwd_mask1[SC_SHORT_LSB+lane*AKB_SC_HIST_BITS+:AKB_SC_HIST_BITS] = {AKB_SC_HIST_BITS{1'b1}};
          trn_fwd_data1[SC_SHORT_LSB+lane*AKB_SC_HIST_BITS+:AKB_SC_HIST_BITS] =
              trn_sc_short_new[old_lane*AKB_SC_HIST_BITS+:AKB_SC_HIST_BITS];
        end
        if (trn_sc_we[old_lane]
            && (trn_a_sc_long_row[old_lane*8+:8] == trn_b_sc_long_row[lane*8+:8])) begin
          trn_fwd_mask1[SC_LONG_LSB+lane*AKB_SC_HIST_BITS+:AKB_SC_HIST_BITS] = {AKB_SC_HIST_BITS{1'b1}};
          trn_fwd_data1[SC_LONG_LSB+lane*AKB_SC_HIST_BITS+:AKB_SC_HIST_BITS] =
              trn_sc_long_new[old_lane*AKB_SC_HIST_BITS+:AKB_SC_HIST_BITS];
        end
      end
    end
    for (depth = 0; depth < RS_DEPTH; depth = depth + 1) begin
      trn_fwd_data1[depth*WORD_W+:WORD_W] = trn_w1d_new[depth*WORD_W+:WORD_W];
      if (trn_bfn_w1d_we[depth]
          && (trn_a_w1d_word[depth*WIDX_W+:WIDX_W] == trn_b_w1d_word[depth*WIDX_W+:WIDX_W])) begin
        for (row = 0; row < 4; row = row + 1) begin
          trn_fwd_mask1[depth*WORD_W+row*ROW_W+:ROW_W] = {ROW_W{trn_w1d_mask[depth*4+row]}};
        end
      end
    end
  end

  // ===========================================================================
  // Set state
  // ===========================================================================
  wire [1:0] trn_popped = trn_wsel_q ? {trn_a_pop, trn_b_pop} : {trn_b_pop, trn_a_pop};

  // Only the younger set takes the commit of the older job
  wire [1:0] trn_fwd = {trn_commit & trn_set_b, trn_commit & ~trn_set_b};

  reg [ROW0_W-1:0] trn_row0_d[0:1];
  reg [ROW1_W-1:0] trn_row1_d[0:1];

  always @* begin
    for (set = 0; set < 2; set = set + 1) begin
      trn_row0_d[set] = trn_arr0[set] ? trn_live0 : trn_row0_q[set];
      trn_row1_d[set] = trn_arr1[set] ? trn_live1 : trn_row1_q[set];
      if (trn_fwd[set]) begin
        trn_row0_d[set] = (trn_row0_d[set] & ~trn_fwd_mask0) | (trn_fwd_data0 & trn_fwd_mask0);
        trn_row1_d[set] = (trn_row1_d[set] & ~trn_fwd_mask1) | (trn_fwd_data1 & trn_fwd_mask1);
      end
    end
  end

  always @(posedge clk) begin
    for (set = 0; set < 2; set = set + 1) begin
      if (trn_arr0[set] || trn_fwd[set]) begin
        trn_row0_q[set] <= trn_row0_d[set];
      end
      if (trn_arr1[set] || trn_fwd[set]) begin
        trn_row1_q[set] <= trn_row1_d[set];
      end
    end
  end

  // Next set flags; a read for a job that leaves in the grant cycle is dropped
  wire       trn_wsel_d = trn_wsel_q ^ (trn_a_pop & ~trn_b_pop);
  wire [1:0] trn_has0_d = (trn_has0_q | trn_arr0) & ~trn_popped;
  wire [1:0] trn_has1_d = (trn_has1_q | trn_arr1) & ~trn_popped;
  wire       trn_fly0_d = bfn_rd0_grant & ~trn_popped[trn_rd0_set];
  wire       trn_fly1_d = bfn_rd1_grant & ~trn_popped[trn_rd1_set];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trn_has0_q <= 2'b00;
      trn_has1_q <= 2'b00;
    end else begin
      trn_has0_q <= trn_has0_d;
      trn_has1_q <= trn_has1_d;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trn_wsel_q     <= 1'b0;
      trn_fly0_q     <= 1'b0;
      trn_fly0_set_q <= 1'b0;
      trn_fly1_q     <= 1'b0;
      trn_fly1_set_q <= 1'b0;
    end else begin
      trn_wsel_q     <= trn_wsel_d;
      trn_fly0_q     <= trn_fly0_d;
      trn_fly0_set_q <= trn_rd0_set;
      trn_fly1_q     <= trn_fly1_d;
      trn_fly1_set_q <= trn_rd1_set;
    end
  end

  // Reads held or arriving for the oldest job of the next cycle, as
  // trn_a_got0 and trn_a_got1 will find them. The pops follow the late build
  // valid, so both cases are formed and the buffer picks one.
  function [1:0] trn_got_after;
    input       a_pop;
    input       b_pop;
    input       wsel;
    input [1:0] has0;
    input [1:0] has1;
    input       grant0;
    input       set0;
    input       grant1;
    input       set1;
    reg   [1:0] popped;
    reg         wsel_next;
    begin
      popped        = wsel ? {a_pop, b_pop} : {b_pop, a_pop};
      wsel_next     = wsel ^ (a_pop & ~b_pop);
      trn_got_after = {
        (has1[wsel_next] & ~popped[wsel_next]) | (grant1 & ~popped[set1] & (set1 == wsel_next)),
        (has0[wsel_next] & ~popped[wsel_next]) | (grant0 & ~popped[set0] & (set0 == wsel_next))
      };
    end
  endfunction

  assign trn_a_got_keep = trn_got_after(trn_commit, 1'b0, trn_wsel_q, trn_has0_q | trn_arr0,
                                        trn_has1_q | trn_arr1, bfn_rd0_grant, trn_rd0_set,
                                        bfn_rd1_grant, trn_rd1_set);
  assign trn_a_got_new  = trn_got_after(trn_a_pop_new, trn_b_pop_new, trn_wsel_q,
                                        trn_has0_q | trn_arr0, trn_has1_q | trn_arr1,
                                        bfn_rd0_grant, trn_rd0_set, bfn_rd1_grant, trn_rd1_set);

endmodule
