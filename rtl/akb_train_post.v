// =============================================================================
// akb_train_post.v
// BTB and indirect writes of committed jobs
// =============================================================================

module akb_train_post #(
    parameter integer RS_DEPTH = 36
) (
    input wire clk,
    input wire rst_n,

    // Oldest committed job with writes left, both lanes
    input wire         trn_post_valid,
    input wire [477:0] trn_post_wr,
    input wire [  1:0] trn_post_btb_pend,
    input wire [  1:0] trn_post_ind_pend,

    input wire btb_wr_ready,
    input wire ind_wr_ready,

    output wire        trn_btb_valid,
    output wire [ 8:0] trn_btb_set,
    output wire [ 1:0] trn_btb_way,
    output wire        trn_btb_alloc,
    output wire [ 3:0] trn_btb_valid_ways,
    output wire [63:0] trn_btb_entry,
    output wire [46:0] trn_btb_pc,
    output wire        trn_btb_s1_new,
    output wire [46:0] trn_btb_s1_target,
    output wire        trn_btb_s1_near,
    output wire [19:0] trn_btb_s1_disp,
    output wire        trn_ind_valid,
    output wire [ 8:0] trn_ind_idx,
    output wire [33:0] trn_ind_entry,

    output wire [1:0] trn_post_btb_done,
    output wire [1:0] trn_post_ind_done,
    output wire       trn_post_leave,
    output wire       trn_post_slow,
    output wire       trn_post_slow_next
);

  /* verilator lint_off UNUSEDPARAM */
  `include "akb_defs.vh"
  `include "akb_train_job.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TP_LANE_W = AKB_TP_LANE_W;
  localparam integer WR = AKB_PC_W - AKB_TL_WR_LSB;  // write field offset within a lane
  localparam [AKB_TJ_WAIT_W-1:0] WAIT_LIMIT = AKB_TJ_WAIT_LIMIT[AKB_TJ_WAIT_W-1:0];

  // ===========================================================================
  // Lane order
  // ===========================================================================
  // Each port takes lane 0 first. A lane's write that repeated the one before
  // it was cleared at commit.
  wire                 trn_btb_lane = ~trn_post_btb_pend[0];
  wire                 trn_ind_lane = ~trn_post_ind_pend[0];
  wire [TP_LANE_W-1:0] trn_btb_src = trn_post_wr[trn_btb_lane*TP_LANE_W+:TP_LANE_W];
  // The indirect port takes only the index and entry of its lane
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TP_LANE_W-1:0] trn_ind_src = trn_post_wr[trn_ind_lane*TP_LANE_W+:TP_LANE_W];
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // BTB write
  // ===========================================================================
  assign trn_btb_valid      = trn_post_valid & (|trn_post_btb_pend);
  assign trn_btb_set        = trn_btb_src[WR+AKB_TL_BTB_SET_LSB+:AKB_BTB_SET_W];
  assign trn_btb_way        = trn_btb_src[WR+AKB_TL_BTB_WAY_LSB+:AKB_BTB_WAY_W];
  assign trn_btb_alloc      = trn_btb_src[WR+AKB_TL_BTB_ALLOC_BIT];
  assign trn_btb_valid_ways = trn_btb_src[WR+AKB_TL_BTB_VWAYS_LSB+:AKB_BTB_WAYS];
  assign trn_btb_entry      = trn_btb_src[WR+AKB_TL_BTB_ENTRY_LSB+:AKB_BTB_ENTRY_W];
  assign trn_btb_pc         = trn_btb_src[0+:AKB_PC_W];
  assign trn_btb_s1_new     = trn_btb_src[WR+AKB_TL_BTB_S1NEW_BIT];
  assign trn_btb_s1_target  = trn_btb_src[WR+AKB_TL_BTB_S1TGT_LSB+:AKB_PC_W];
  assign trn_btb_s1_near    = trn_btb_src[WR+AKB_TL_BTB_S1NEAR_BIT];
  assign trn_btb_s1_disp    = trn_btb_src[WR+AKB_TL_BTB_S1DISP_LSB+:AKB_BTB_S1_TGT_W];

  // ===========================================================================
  // Indirect write
  // ===========================================================================
  assign trn_ind_valid      = trn_post_valid & (|trn_post_ind_pend);
  assign trn_ind_idx        = trn_ind_src[WR+AKB_TL_IND_IDX_LSB+:AKB_IND_IDX_W];
  assign trn_ind_entry      = trn_ind_src[WR+AKB_TL_IND_ENTRY_LSB+:AKB_IND_ENTRY_W];

  // ===========================================================================
  // Completion
  // ===========================================================================
  wire trn_btb_go = trn_btb_valid & btb_wr_ready;
  wire trn_ind_go = trn_ind_valid & ind_wr_ready;

  assign trn_post_btb_done = {trn_btb_go & trn_btb_lane, trn_btb_go & ~trn_btb_lane};
  assign trn_post_ind_done = {trn_ind_go & trn_ind_lane, trn_ind_go & ~trn_ind_lane};
  assign trn_post_leave    = trn_post_valid & ((trn_post_btb_pend & ~trn_post_btb_done) == 2'b00)
                           & ((trn_post_ind_pend & ~trn_post_ind_done) == 2'b00);

  // ===========================================================================
  // Write wait
  // ===========================================================================
  // Each port counts the cycles in which its write was offered and refused,
  // from the last write it took, and stops at the limit.
  reg  [AKB_TJ_WAIT_W-1:0] trn_btb_wait_q;
  reg  [AKB_TJ_WAIT_W-1:0] trn_ind_wait_q;

  wire [AKB_TJ_WAIT_W-1:0] trn_btb_wait_d = trn_btb_go ? {AKB_TJ_WAIT_W{1'b0}}
                                          : trn_btb_wait_q + {{(AKB_TJ_WAIT_W - 1) {1'b0}},
                                            trn_btb_valid & (trn_btb_wait_q != WAIT_LIMIT)};
  wire [AKB_TJ_WAIT_W-1:0] trn_ind_wait_d = trn_ind_go ? {AKB_TJ_WAIT_W{1'b0}}
                                          : trn_ind_wait_q + {{(AKB_TJ_WAIT_W - 1) {1'b0}},
                                            trn_ind_valid & (trn_ind_wait_q != WAIT_LIMIT)};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trn_btb_wait_q <= {AKB_TJ_WAIT_W{1'b0}};
      trn_ind_wait_q <= {AKB_TJ_WAIT_W{1'b0}};
    end else begin
      trn_btb_wait_q <= trn_btb_wait_d;
      trn_ind_wait_q <= trn_ind_wait_d;
    end
  end

  assign trn_post_slow      = (trn_btb_wait_q == WAIT_LIMIT) | (trn_ind_wait_q == WAIT_LIMIT);
  assign trn_post_slow_next = (trn_btb_wait_d == WAIT_LIMIT) | (trn_ind_wait_d == WAIT_LIMIT);

endmodule
