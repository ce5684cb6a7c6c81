// =============================================================================
// akb_train_post.v
// BTB and indirect writes of committed jobs
// =============================================================================

module akb_train_post #(
    parameter integer RS_DEPTH = 36
) (
    // Oldest committed job with writes left
    input wire         trn_post_valid,
    input wire [ 46:0] trn_post_pc,
    input wire [191:0] trn_post_wr,
    input wire         trn_post_btb_pend,
    input wire         trn_post_ind_pend,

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

    output wire trn_post_btb_done,
    output wire trn_post_ind_done,
    output wire trn_post_leave
);

  /* verilator lint_off UNUSEDPARAM */
  `include "akb_defs.vh"
  `include "akb_train_job.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // BTB write
  // ===========================================================================
  assign trn_btb_valid = trn_post_valid & trn_post_btb_pend;
  assign trn_btb_set = trn_post_wr[AKB_TJ_BTB_SET_LSB-AKB_TJ_WR_LSB+:AKB_BTB_SET_W];
  assign trn_btb_way = trn_post_wr[AKB_TJ_BTB_WAY_LSB-AKB_TJ_WR_LSB+:AKB_BTB_WAY_W];
  assign trn_btb_alloc = trn_post_wr[AKB_TJ_BTB_ALLOC_BIT-AKB_TJ_WR_LSB];
  assign trn_btb_valid_ways = trn_post_wr[AKB_TJ_BTB_VWAYS_LSB-AKB_TJ_WR_LSB+:AKB_BTB_WAYS];
  assign trn_btb_entry = trn_post_wr[AKB_TJ_BTB_ENTRY_LSB-AKB_TJ_WR_LSB+:AKB_BTB_ENTRY_W];
  assign trn_btb_pc = trn_post_pc;
  assign trn_btb_s1_new = trn_post_wr[AKB_TJ_BTB_S1NEW_BIT-AKB_TJ_WR_LSB];
  assign trn_btb_s1_target = trn_post_wr[AKB_TJ_BTB_S1TGT_LSB-AKB_TJ_WR_LSB+:AKB_PC_W];
  assign trn_btb_s1_near = trn_post_wr[AKB_TJ_BTB_S1NEAR_BIT-AKB_TJ_WR_LSB];
  assign trn_btb_s1_disp = trn_post_wr[AKB_TJ_BTB_S1DISP_LSB-AKB_TJ_WR_LSB+:AKB_BTB_S1_TGT_W];

  // ===========================================================================
  // Indirect write
  // ===========================================================================
  assign trn_ind_valid = trn_post_valid & trn_post_ind_pend;
  assign trn_ind_idx = trn_post_wr[AKB_TJ_IND_IDX_LSB-AKB_TJ_WR_LSB+:AKB_IND_IDX_W];
  assign trn_ind_entry = trn_post_wr[AKB_TJ_IND_ENTRY_LSB-AKB_TJ_WR_LSB+:AKB_IND_ENTRY_W];

  // ===========================================================================
  // Completion
  // ===========================================================================
  assign trn_post_btb_done = trn_btb_valid & btb_wr_ready;
  assign trn_post_ind_done = trn_ind_valid & ind_wr_ready;
  assign trn_post_leave     = trn_post_valid & (~trn_post_btb_pend | btb_wr_ready)
                            & (~trn_post_ind_pend | ind_wr_ready);

endmodule
