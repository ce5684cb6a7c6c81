// =============================================================================
// akb_train_lane.v
// Job lane built from one retired block
// =============================================================================

module akb_train_lane #(
    parameter integer RS_DEPTH = 36
) (
    input wire clk,
    input wire rst_n,

    // Retired block, captured
    input wire         trn_valid_b1,
    input wire [315:0] trn_raw_b1,
    input wire [ 10:0] trn_ghist_b1,
    input wire [ 31:0] trn_path_b1,
    input wire [ 31:0] trn_key_b1,
    input wire         trn_hart_b1,

    // Threshold after the commit of the cycle in which the job is created
    input wire [7:0] bfn_theta,

    output wire [352:0] trn_lane_b2,
    output wire         trn_work_b2
);

  // The shared files hold names for every unit, and a hash uses only some bits
  // of its arguments
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "akb_defs.vh"
  `include "akb_hash.vh"
  `include "akb_train_job.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PC_W = AKB_PC_W;
  localparam integer SUM_W = AKB_SUM_W;
  localparam [AKB_CTR_W-1:0] CTR_NEW = 2'd2;
  localparam [AKB_CTR_W-1:0] CTR_NEW_NT = 2'd1;
  localparam [AKB_CTR_W-1:0] CTR_MAX = 2'd3;

  // Item codes of the BTB insertion
  localparam [1:0] ITEM_NONE = 2'd0;
  localparam [1:0] ITEM_OLD0 = 2'd1;
  localparam [1:0] ITEM_OLD1 = 2'd2;
  localparam [1:0] ITEM_DISC = 2'd3;

  // ===========================================================================
  // B1: hashes and target arithmetic
  // ===========================================================================
  wire [PC_W-1:0] trn_pc_b1 = trn_raw_b1[AKB_TR_PC_LSB+:PC_W];
  wire [PC_W-1:0] trn_next_pc_b1 = trn_raw_b1[AKB_TR_NEXT_LSB+:PC_W];
  wire [63:0] trn_bent_b1 = trn_raw_b1[AKB_TR_BENT_LSB+:64];
  wire [3:0] trn_disc_off_b1 = trn_raw_b1[AKB_TR_DISC_OFF_LSB+:4];

  wire [AKB_BTB_SET_W-1:0] trn_btb_set_b1 = akb_btb_set(trn_pc_b1, trn_key_b1, trn_hart_b1);
  wire [AKB_BTB_TAG_W-1:0] trn_btb_tag_b1 = akb_btb_tag(trn_pc_b1, trn_key_b1, trn_hart_b1);

  // Entry the BTB rule starts from. It is picked here because the hit bit
  // fans out to every entry bit, which made the rule miss the clock in B2.
  wire [63:0] trn_e_b1 = trn_raw_b1[AKB_TR_BHIT_BIT] ? trn_bent_b1 : {trn_btb_tag_b1, 52'd0};
  wire [AKB_BST_ROW_W-1:0] trn_bst_row_b1 = akb_bst_row(trn_pc_b1, trn_key_b1, trn_hart_b1);
  wire [AKB_W2D_ROW_W-1:0] trn_w2d_row_b1 = akb_w2d_row(trn_pc_b1, trn_key_b1, trn_hart_b1);
  wire [AKB_W1D_LANE_W-1:0] trn_w1d_lane_b1 = akb_w1d_lane(trn_pc_b1);
  wire [AKB_IND_IDX_W-1:0] trn_ind_idx_b1 = akb_ind_idx(
      trn_pc_b1, trn_path_b1, trn_key_b1, trn_hart_b1
  );
  wire [AKB_IND_TAG_W-1:0] trn_ind_tag_b1 = akb_ind_tag(trn_pc_b1, trn_key_b1, trn_hart_b1);

  // The upper part of a displacement is computed for both borrows and picked
  // by the lower part. A single 47-bit subtract was built as a ripple chain
  // that missed the clock.
  localparam integer DISP_LOW_W = 24;

  function [PC_W-1:0] disp_of;
    input [PC_W-1:0] to_pc;
    input [PC_W-1:0] from_pc;
    reg [DISP_LOW_W:0] low;
    reg [PC_W-DISP_LOW_W-1:0] high;
    reg [PC_W-DISP_LOW_W-1:0] high_borrow;
    begin
      low = {1'b0, to_pc[DISP_LOW_W-1:0]} - {1'b0, from_pc[DISP_LOW_W-1:0]};
      high = to_pc[PC_W-1:DISP_LOW_W] - from_pc[PC_W-1:DISP_LOW_W];
      high_borrow = to_pc[PC_W-1:DISP_LOW_W] + ~from_pc[PC_W-1:DISP_LOW_W];
      disp_of = {low[DISP_LOW_W] ? high_borrow : high, low[DISP_LOW_W-1:0]};
    end
  endfunction

  // Discovered branch as a slot 0 target
  wire [PC_W-1:0] trn_disc_pc_b1 = {trn_pc_b1[PC_W-1:AKB_OFF_W], trn_disc_off_b1};
  wire [PC_W-1:0] trn_disc_disp_b1 = disp_of(trn_next_pc_b1, trn_disc_pc_b1);
  wire [PC_W-AKB_BTB_S0_TGT_W:0] trn_disc_top_b1 = trn_disc_disp_b1[PC_W-1:AKB_BTB_S0_TGT_W-1];
  wire trn_disc_fit_b1 = (&trn_disc_top_b1) | ~(|trn_disc_top_b1);
  wire [PC_W-AKB_BTB_S1_TGT_W:0] trn_disc_top1_b1 = trn_disc_disp_b1[PC_W-1:AKB_BTB_S1_TGT_W-1];
  wire trn_disc_near_b1 = (&trn_disc_top1_b1) | ~(|trn_disc_top1_b1);

  // Slot 0 target for a taken conditional slot 0
  wire [AKB_OFF_W-1:0] trn_bent_off0_b1 = trn_bent_b1[AKB_BE_S0OFF_LSB+:AKB_OFF_W];
  wire [PC_W-1:0] trn_s0_pc_b1 = {trn_pc_b1[PC_W-1:AKB_OFF_W], trn_bent_off0_b1};
  wire [PC_W-1:0] trn_s0_disp_b1 = disp_of(trn_next_pc_b1, trn_s0_pc_b1);
  wire [PC_W-AKB_BTB_S0_TGT_W:0] trn_s0_top_b1 = trn_s0_disp_b1[PC_W-1:AKB_BTB_S0_TGT_W-1];
  wire trn_s0_fit_b1 = (&trn_s0_top_b1) | ~(|trn_s0_top_b1);

  // Recorded near slot 1 target against the retired next PC
  wire [AKB_OFF_W-1:0] trn_bent_off1_b1 = trn_bent_b1[AKB_BE_S1OFF_LSB+:AKB_OFF_W];
  wire [AKB_BTB_S1_TGT_W-1:0] trn_bent_tgt1_b1 = trn_bent_b1[AKB_BE_S1TGT_LSB+:AKB_BTB_S1_TGT_W];
  wire [PC_W-1:0] trn_s1_pc_b1 = {trn_pc_b1[PC_W-1:AKB_OFF_W], trn_bent_off1_b1};
  wire [PC_W-1:0] trn_s1_disp_b1 = disp_of(trn_next_pc_b1, trn_s1_pc_b1);
  wire [PC_W-AKB_BTB_S1_TGT_W:0] trn_s1_top_b1 = trn_s1_disp_b1[PC_W-1:AKB_BTB_S1_TGT_W-1];
  wire trn_s1_near_b1 = (&trn_s1_top_b1) | ~(|trn_s1_top_b1);
  wire trn_s1_same_b1 = ~trn_bent_b1[AKB_BE_S1FAR_BIT] & trn_s1_near_b1
                      & (trn_s1_disp_b1[AKB_BTB_S1_TGT_W-1:0] == trn_bent_tgt1_b1);
  wire trn_s1_fit_b1 = (&trn_s1_disp_b1[PC_W-1:AKB_BTB_S0_TGT_W-1])
                     | ~(|trn_s1_disp_b1[PC_W-1:AKB_BTB_S0_TGT_W-1]);

  // Indirect targets stay within the block's 4 MiB region
  localparam integer IND_HI_LSB = AKB_IND_TGT_W;
  wire trn_ind_region_b1 = (trn_next_pc_b1[PC_W-1:IND_HI_LSB] == trn_pc_b1[PC_W-1:IND_HI_LSB]);

  // ===========================================================================
  // B2: registers
  // ===========================================================================
  reg trn_valid_q;
  reg [AKB_TR_W-1:0] trn_raw_b2;
  reg [AKB_UNFILT_W-1:0] trn_ghist_b2;
  reg [7:0] trn_theta_b2;
  reg [AKB_BTB_SET_W-1:0] trn_btb_set_b2;
  reg [63:0] trn_e_b2;
  reg [AKB_BST_ROW_W-1:0] trn_bst_row_b2;
  reg [AKB_W2D_ROW_W-1:0] trn_w2d_row_b2;
  reg [AKB_W1D_LANE_W-1:0] trn_w1d_lane_b2;
  reg [AKB_IND_IDX_W-1:0] trn_ind_idx_b2;
  reg [AKB_IND_TAG_W-1:0] trn_ind_tag_b2;
  reg trn_s0_fit_b2;
  reg [AKB_BTB_S0_TGT_W-1:0] trn_s0_disp_b2;
  reg trn_disc_fit_b2;
  reg trn_disc_near_b2;
  reg [AKB_BTB_S1_TGT_W-1:0] trn_disc_disp_b2;
  reg trn_s1_near_b2;
  reg [AKB_BTB_S1_TGT_W-1:0] trn_s1_disp_b2;
  reg trn_s1_same_b2;
  reg trn_s1_fit_b2;
  reg trn_ind_region_b2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trn_valid_q <= 1'b0;
    end else begin
      trn_valid_q <= trn_valid_b1;
    end
  end

  always @(posedge clk) begin
    if (trn_valid_b1) begin
      trn_raw_b2        <= trn_raw_b1;
      trn_ghist_b2      <= trn_ghist_b1;
      trn_theta_b2      <= bfn_theta;
      trn_btb_set_b2    <= trn_btb_set_b1;
      trn_e_b2          <= trn_e_b1;
      trn_bst_row_b2    <= trn_bst_row_b1;
      trn_w2d_row_b2    <= trn_w2d_row_b1;
      trn_w1d_lane_b2   <= trn_w1d_lane_b1;
      trn_ind_idx_b2    <= trn_ind_idx_b1;
      trn_ind_tag_b2    <= trn_ind_tag_b1;
      trn_s0_fit_b2     <= trn_s0_fit_b1;
      trn_s0_disp_b2    <= trn_s0_disp_b1[AKB_BTB_S0_TGT_W-1:0];
      trn_disc_fit_b2   <= trn_disc_fit_b1;
      trn_disc_near_b2  <= trn_disc_near_b1;
      trn_disc_disp_b2  <= trn_disc_disp_b1[AKB_BTB_S1_TGT_W-1:0];
      trn_s1_near_b2    <= trn_s1_near_b1;
      trn_s1_disp_b2    <= trn_s1_disp_b1[AKB_BTB_S1_TGT_W-1:0];
      trn_s1_same_b2    <= trn_s1_same_b1;
      trn_s1_fit_b2     <= trn_s1_fit_b1;
      trn_ind_region_b2 <= trn_ind_region_b1;
    end
  end

  // Captured fields
  wire [        1:0] trn_level_b2 = trn_raw_b2[AKB_TR_LEVEL_LSB+:2];
  wire [        3:0] trn_outcome_b2 = trn_raw_b2[AKB_TR_OUTCOME_LSB+:4];
  wire [   PC_W-1:0] trn_pc_b2 = trn_raw_b2[AKB_TR_PC_LSB+:PC_W];
  wire [   PC_W-1:0] trn_next_pc_b2 = trn_raw_b2[AKB_TR_NEXT_LSB+:PC_W];
  wire               trn_bhit_b2 = trn_raw_b2[AKB_TR_BHIT_BIT];
  wire [        1:0] trn_bway_b2 = trn_raw_b2[AKB_TR_BWAY_LSB+:2];
  wire [        3:0] trn_bvld_b2 = trn_raw_b2[AKB_TR_BVLD_LSB+:4];
  wire [       63:0] trn_bent_b2 = trn_raw_b2[AKB_TR_BENT_LSB+:64];
  wire               trn_ihit_b2 = trn_raw_b2[AKB_TR_IHIT_BIT];
  wire [       33:0] trn_ient_b2 = trn_raw_b2[AKB_TR_IENT_LSB+:34];
  wire [        1:0] trn_sv_b2 = trn_raw_b2[AKB_TR_SV_LSB+:2];
  wire [        5:0] trn_stype_b2 = trn_raw_b2[AKB_TR_STYPE_LSB+:6];
  wire [        7:0] trn_soff_b2 = trn_raw_b2[AKB_TR_SOFF_LSB+:8];
  wire [        3:0] trn_sstat_b2 = trn_raw_b2[AKB_TR_SSTAT_LSB+:4];
  wire [2*SUM_W-1:0] trn_ssum_b2 = trn_raw_b2[AKB_TR_SSUM_LSB+:2*SUM_W];
  wire [        1:0] trn_slhit_b2 = trn_raw_b2[AKB_TR_SLHIT_LSB+:2];
  wire [       11:0] trn_slid_b2 = trn_raw_b2[AKB_TR_SLID_LSB+:12];
  wire               trn_disc_valid_b2 = trn_raw_b2[AKB_TR_DISC_V_BIT];
  wire [        3:0] trn_disc_off_b2 = trn_raw_b2[AKB_TR_DISC_OFF_LSB+:4];
  wire [        2:0] trn_disc_type_b2 = trn_raw_b2[AKB_TR_DISC_TYPE_LSB+:3];
  wire               trn_disc_cmp_b2 = trn_raw_b2[AKB_TR_DISC_CMP_BIT];
  wire               trn_disc_taken_b2 = trn_raw_b2[AKB_TR_DISC_TAKEN_BIT];
  wire [       19:0] trn_loop_cnt_b2 = trn_raw_b2[AKB_TR_LOOP_CNT_LSB+:20];

  // ===========================================================================
  // B2: slot outcomes and neural work
  // ===========================================================================
  // A slot that is not in the entry counts as unreached whatever retire said
  wire [        1:0] trn_eo0_b2 = trn_sv_b2[0] ? trn_outcome_b2[1:0] : AKB_OUT_UNREACHED;
  wire [        1:0] trn_eo1_b2 = trn_sv_b2[1] ? trn_outcome_b2[3:2] : AKB_OUT_UNREACHED;

  wire [        1:0] trn_resolved_b2;
  assign trn_resolved_b2[0] = (trn_eo0_b2 == AKB_OUT_NOT_TAKEN) | (trn_eo0_b2 == AKB_OUT_TAKEN);
  assign trn_resolved_b2[1] = (trn_eo1_b2 == AKB_OUT_NOT_TAKEN) | (trn_eo1_b2 == AKB_OUT_TAKEN);

  wire [1:0] trn_taken_b2 = {trn_eo1_b2 == AKB_OUT_TAKEN, trn_eo0_b2 == AKB_OUT_TAKEN};

  wire       trn_neural_b2 = (trn_level_b2 != AKB_LVL_BASE);
  wire       trn_loop_lvl_b2 = (trn_level_b2 == AKB_LVL_LOOP);

  wire [1:0] trn_cond_b2 = {trn_stype_b2[5:3] == AKB_BR_COND, trn_stype_b2[2:0] == AKB_BR_COND};
  wire [1:0] trn_live_b2 = {2{trn_neural_b2}} & trn_resolved_b2 & trn_cond_b2;

  // Status work where the recorded status can still move
  function trn_stat_moves;
    input [1:0] status;
    input taken;
    begin
      trn_stat_moves = (status == AKB_ST_UNSEEN) | ((status == AKB_ST_BIASED_NT) & taken)
                     | ((status == AKB_ST_BIASED_T) & ~taken);
    end
  endfunction

  wire [2:0] trn_src_b2;
  assign trn_src_b2[0] = trn_live_b2[0] & trn_stat_moves(trn_sstat_b2[1:0], trn_taken_b2[0]);
  assign trn_src_b2[1] = trn_live_b2[1] & trn_stat_moves(trn_sstat_b2[3:2], trn_taken_b2[1]);
  assign trn_src_b2[2] = trn_neural_b2 & trn_disc_valid_b2 & (trn_disc_type_b2 == AKB_BR_COND);

  wire [1:0] trn_nb_b2;
  assign trn_nb_b2[0] = trn_live_b2[0] & (trn_sstat_b2[1:0] == AKB_ST_NON_BIASED);
  assign trn_nb_b2[1] = trn_live_b2[1] & (trn_sstat_b2[3:2] == AKB_ST_NON_BIASED);

  // Weight work
  wire [SUM_W-1:0] trn_sum0_b2 = trn_ssum_b2[0+:SUM_W];
  wire [SUM_W-1:0] trn_sum1_b2 = trn_ssum_b2[SUM_W+:SUM_W];
  wire [      1:0] trn_neg_b2 = {trn_sum1_b2[SUM_W-1], trn_sum0_b2[SUM_W-1]};
  wire [SUM_W-1:0] trn_mag0_b2 = trn_neg_b2[0] ? (~trn_sum0_b2 + 1'b1) : trn_sum0_b2;
  wire [SUM_W-1:0] trn_mag1_b2 = trn_neg_b2[1] ? (~trn_sum1_b2 + 1'b1) : trn_sum1_b2;
  wire [SUM_W-1:0] trn_limit_b2 = {{(SUM_W - AKB_THETA_W) {1'b0}}, trn_theta_b2};
  wire [      1:0] trn_wrong_b2 = ~trn_neg_b2 ^ trn_taken_b2;

  wire [      1:0] trn_small_b2;
  assign trn_small_b2[0] = (trn_mag0_b2 <= trn_limit_b2);
  assign trn_small_b2[1] = (trn_mag1_b2 <= trn_limit_b2);

  wire [1:0] trn_train_b2 = trn_nb_b2 & (trn_wrong_b2 | trn_small_b2);

  // Corrector work from the recorded sign and confidence bits of d
  wire [1:0] trn_scs_b2 = trn_raw_b2[AKB_TR_SCS_LSB+:2];
  wire [1:0] trn_scc_b2 = trn_raw_b2[AKB_TR_SCC_LSB+:2];
  wire [1:0] trn_sc_wrong_b2 = trn_scs_b2 ^ trn_taken_b2;
  wire [1:0] trn_sc_train_b2 = trn_nb_b2 & (trn_sc_wrong_b2 | ~trn_scc_b2);
  wire [AKB_SC_ROW_W-1:0] trn_sc_short_b2 = trn_raw_b2[AKB_TR_SC_SHORT_LSB+:AKB_SC_ROW_W];
  wire [AKB_SC_ROW_W-1:0] trn_sc_long_b2 = trn_raw_b2[AKB_TR_SC_LONG_LSB+:AKB_SC_ROW_W];

  // Loop work
  wire [1:0] trn_loop_sv_b2;
  assign trn_loop_sv_b2 = trn_nb_b2 & {2{trn_loop_lvl_b2}} & (trn_slhit_b2 | trn_wrong_b2);

  // ===========================================================================
  // B2: BTB rule
  // ===========================================================================

  wire                        trn_e_end_b2 = trn_e_b2[AKB_BE_END_BIT];
  wire                        trn_e_v0_b2 = trn_e_b2[AKB_BE_S0V_BIT];
  wire [       AKB_OFF_W-1:0] trn_e_off0_b2 = trn_e_b2[AKB_BE_S0OFF_LSB+:AKB_OFF_W];
  wire [AKB_BTB_S0_TGT_W-1:0] trn_e_tgt0_b2 = trn_e_b2[AKB_BE_S0TGT_LSB+:AKB_BTB_S0_TGT_W];
  wire [       AKB_CTR_W-1:0] trn_e_ctr0_b2 = trn_e_b2[AKB_BE_S0CTR_LSB+:AKB_CTR_W];
  wire                        trn_e_cmp0_b2 = trn_e_b2[AKB_BE_S0CMP_BIT];
  wire [                 2:0] trn_e_typ1_b2 = trn_e_b2[AKB_BE_S1TYP_LSB+:3];
  wire [       AKB_OFF_W-1:0] trn_e_off1_b2 = trn_e_b2[AKB_BE_S1OFF_LSB+:AKB_OFF_W];
  wire [AKB_BTB_S1_TGT_W-1:0] trn_e_tgt1_b2 = trn_e_b2[AKB_BE_S1TGT_LSB+:AKB_BTB_S1_TGT_W];
  wire                        trn_e_far1_b2 = trn_e_b2[AKB_BE_S1FAR_BIT];
  wire                        trn_e_cmp1_b2 = trn_e_b2[AKB_BE_S1CMP_BIT];
  wire [       AKB_CTR_W-1:0] trn_e_ctr1_b2 = trn_e_b2[AKB_BE_S1CTR_LSB+:AKB_CTR_W];

  // Step 1: counters of resolved conditional slots
  reg  [       AKB_CTR_W-1:0] trn_ctr0_b2;
  reg  [       AKB_CTR_W-1:0] trn_ctr1_b2;

  always @* begin
    trn_ctr0_b2 = trn_e_ctr0_b2;
    if (trn_e_v0_b2 && trn_resolved_b2[0]) begin
      if (trn_taken_b2[0] && (trn_e_ctr0_b2 != CTR_MAX)) begin
        trn_ctr0_b2 = trn_e_ctr0_b2 + 1'b1;
      end else if (!trn_taken_b2[0] && (trn_e_ctr0_b2 != {AKB_CTR_W{1'b0}})) begin
        trn_ctr0_b2 = trn_e_ctr0_b2 - 1'b1;
      end
    end
    trn_ctr1_b2 = trn_e_ctr1_b2;
    if ((trn_e_typ1_b2 == AKB_BR_COND) && trn_resolved_b2[1]) begin
      if (trn_taken_b2[1] && (trn_e_ctr1_b2 != CTR_MAX)) begin
        trn_ctr1_b2 = trn_e_ctr1_b2 + 1'b1;
      end else if (!trn_taken_b2[1] && (trn_e_ctr1_b2 != {AKB_CTR_W{1'b0}})) begin
        trn_ctr1_b2 = trn_e_ctr1_b2 - 1'b1;
      end
    end
  end

  // Step 2: new targets of taken slots
  wire trn_new0_2_b2 = trn_e_v0_b2 & trn_taken_b2[0] & trn_s0_fit_b2;
  wire [AKB_BTB_S0_TGT_W-1:0] trn_tgt0_2_b2 = trn_new0_2_b2 ? trn_s0_disp_b2 : trn_e_tgt0_b2;

  wire trn_e_retarget1_b2 = (trn_e_typ1_b2 == AKB_BR_COND) | (trn_e_typ1_b2 == AKB_BR_IJUMP)
                          | (trn_e_typ1_b2 == AKB_BR_ICALL);
  wire trn_new1_2_b2 = trn_e_retarget1_b2 & trn_taken_b2[1] & ~trn_s1_same_b2;

  // Step 3: slots that are no branch
  wire trn_rm0_b2 = trn_e_v0_b2 & (trn_eo0_b2 == AKB_OUT_NOT_BRANCH);
  wire trn_rm1_b2 = (trn_e_typ1_b2 != AKB_BR_NONE) & (trn_eo1_b2 == AKB_OUT_NOT_BRANCH);

  wire trn_v0_3_b2 = trn_e_v0_b2 & ~trn_rm0_b2;
  wire trn_v1_3_b2 = (trn_e_typ1_b2 != AKB_BR_NONE) & ~trn_rm1_b2;
  wire [2:0] trn_typ1_3_b2 = trn_rm1_b2 ? AKB_BR_NONE : trn_e_typ1_b2;
  wire trn_end_3_b2 = trn_e_end_b2 & ~trn_rm1_b2;
  wire trn_new1_3_b2 = trn_new1_2_b2 & ~trn_rm1_b2;

  // Step 4: discovered branch, kept slots assumed in offset order
  wire trn_d_ok_b2 = trn_disc_valid_b2 & (trn_disc_type_b2 != AKB_BR_NONE)
                   & (trn_disc_type_b2 != AKB_RD_FLUSH_ALL);
  wire trn_d_cond_b2 = (trn_disc_type_b2 == AKB_BR_COND);

  wire trn_k0_b2 = trn_v0_3_b2 & (trn_e_off0_b2 != trn_disc_off_b2);
  wire trn_k1_b2 = trn_v1_3_b2 & (trn_e_off1_b2 != trn_disc_off_b2);
  wire trn_b0_b2 = trn_k0_b2 & (trn_e_off0_b2 < trn_disc_off_b2);
  wire trn_b1_b2 = trn_k1_b2 & (trn_e_off1_b2 < trn_disc_off_b2);

  reg [1:0] trn_item0_b2;
  reg [1:0] trn_item1_b2;
  reg trn_three_b2;
  reg trn_first_cond_b2;
  reg [1:0] trn_src0_b2;
  reg [1:0] trn_src1_b2;
  reg trn_fit_b2;
  reg trn_end4_b2;

  always @* begin
    // First and second item of the merged list
    trn_three_b2 = trn_k0_b2 & trn_k1_b2;
    if (!trn_b0_b2 && !trn_b1_b2) begin
      trn_item0_b2 = ITEM_DISC;
      trn_item1_b2 = trn_k0_b2 ? ITEM_OLD0 : (trn_k1_b2 ? ITEM_OLD1 : ITEM_NONE);
    end else if (trn_b0_b2 && trn_b1_b2) begin
      trn_item0_b2 = ITEM_OLD0;
      trn_item1_b2 = ITEM_OLD1;
    end else begin
      trn_item0_b2 = trn_b0_b2 ? ITEM_OLD0 : ITEM_OLD1;
      trn_item1_b2 = ITEM_DISC;
    end

    case (trn_item0_b2)
      ITEM_OLD0: trn_first_cond_b2 = 1'b1;
      ITEM_OLD1: trn_first_cond_b2 = (trn_typ1_3_b2 == AKB_BR_COND);
      default:   trn_first_cond_b2 = trn_d_cond_b2;
    endcase

    if (trn_first_cond_b2) begin
      trn_src0_b2 = trn_item0_b2;
      trn_src1_b2 = trn_item1_b2;
      trn_end4_b2 = trn_three_b2;
    end else begin
      trn_src0_b2 = ITEM_NONE;
      trn_src1_b2 = trn_item0_b2;
      trn_end4_b2 = 1'b0;
    end

    // A slot 0 target is a 12-bit offset
    case (trn_src0_b2)
      ITEM_DISC: trn_fit_b2 = trn_disc_fit_b2;
      ITEM_OLD1:
      trn_fit_b2 = trn_new1_3_b2 ? trn_s1_fit_b2
                 : ~trn_e_far1_b2 & ((&trn_e_tgt1_b2[AKB_BTB_S1_TGT_W-1:AKB_BTB_S0_TGT_W-1])
                                   | ~(|trn_e_tgt1_b2[AKB_BTB_S1_TGT_W-1:AKB_BTB_S0_TGT_W-1]));
      default: trn_fit_b2 = 1'b1;
    endcase

    // Without an insertion the entry keeps its slots
    if (!(trn_d_ok_b2 && trn_fit_b2)) begin
      trn_src0_b2 = trn_v0_3_b2 ? ITEM_OLD0 : ITEM_NONE;
      trn_src1_b2 = trn_v1_3_b2 ? ITEM_OLD1 : ITEM_NONE;
      trn_end4_b2 = trn_end_3_b2;
    end
  end

  // A discovered conditional branch that was not taken holds the
  // fall-through as its target, so it starts predicting not taken
  wire [AKB_CTR_W-1:0] trn_d_ctr_b2 = (trn_d_cond_b2 & ~trn_disc_taken_b2) ? CTR_NEW_NT : CTR_NEW;

  // New entry fields
  reg                        trn_n_v0_b2;
  reg [       AKB_OFF_W-1:0] trn_n_off0_b2;
  reg [AKB_BTB_S0_TGT_W-1:0] trn_n_tgt0_b2;
  reg [       AKB_CTR_W-1:0] trn_n_ctr0_b2;
  reg                        trn_n_cmp0_b2;
  reg [                 2:0] trn_n_typ1_b2;
  reg [       AKB_OFF_W-1:0] trn_n_off1_b2;
  reg [AKB_BTB_S1_TGT_W-1:0] trn_n_tgt1_b2;
  reg                        trn_n_far1_b2;
  reg                        trn_n_cmp1_b2;
  reg [       AKB_CTR_W-1:0] trn_n_ctr1_b2;
  reg                        trn_n_new1_b2;

  always @* begin
    trn_n_v0_b2   = 1'b0;
    trn_n_off0_b2 = {AKB_OFF_W{1'b0}};
    trn_n_tgt0_b2 = {AKB_BTB_S0_TGT_W{1'b0}};
    trn_n_ctr0_b2 = {AKB_CTR_W{1'b0}};
    trn_n_cmp0_b2 = 1'b0;
    case (trn_src0_b2)
      ITEM_OLD0: begin
        trn_n_v0_b2   = 1'b1;
        trn_n_off0_b2 = trn_e_off0_b2;
        trn_n_tgt0_b2 = trn_tgt0_2_b2;
        trn_n_ctr0_b2 = trn_ctr0_b2;
        trn_n_cmp0_b2 = trn_e_cmp0_b2;
      end
      ITEM_OLD1: begin
        trn_n_v0_b2   = 1'b1;
        trn_n_off0_b2 = trn_e_off1_b2;
        trn_n_tgt0_b2 = trn_new1_3_b2 ? trn_s1_disp_b2[AKB_BTB_S0_TGT_W-1:0]
                                      : trn_e_tgt1_b2[AKB_BTB_S0_TGT_W-1:0];
        trn_n_ctr0_b2 = trn_ctr1_b2;
        trn_n_cmp0_b2 = trn_e_cmp1_b2;
      end
      ITEM_DISC: begin
        trn_n_v0_b2   = 1'b1;
        trn_n_off0_b2 = trn_disc_off_b2;
        trn_n_tgt0_b2 = trn_disc_disp_b2[AKB_BTB_S0_TGT_W-1:0];
        trn_n_ctr0_b2 = trn_d_ctr_b2;
        trn_n_cmp0_b2 = trn_disc_cmp_b2;
      end
      default: ;
    endcase

    trn_n_typ1_b2 = AKB_BR_NONE;
    trn_n_off1_b2 = {AKB_OFF_W{1'b0}};
    trn_n_tgt1_b2 = {AKB_BTB_S1_TGT_W{1'b0}};
    trn_n_far1_b2 = 1'b0;
    trn_n_cmp1_b2 = 1'b0;
    trn_n_ctr1_b2 = {AKB_CTR_W{1'b0}};
    trn_n_new1_b2 = 1'b0;
    case (trn_src1_b2)
      ITEM_OLD0: begin
        trn_n_typ1_b2 = AKB_BR_COND;
        trn_n_off1_b2 = trn_e_off0_b2;
        trn_n_tgt1_b2 = {
          {(AKB_BTB_S1_TGT_W - AKB_BTB_S0_TGT_W) {trn_tgt0_2_b2[AKB_BTB_S0_TGT_W-1]}}, trn_tgt0_2_b2
        };
        trn_n_cmp1_b2 = trn_e_cmp0_b2;
        trn_n_ctr1_b2 = trn_ctr0_b2;
      end
      ITEM_OLD1: begin
        trn_n_typ1_b2 = trn_typ1_3_b2;
        trn_n_off1_b2 = trn_e_off1_b2;
        trn_n_tgt1_b2 = trn_new1_3_b2 ? {AKB_BTB_S1_TGT_W{1'b0}} : trn_e_tgt1_b2;
        trn_n_far1_b2 = ~trn_new1_3_b2 & trn_e_far1_b2;
        trn_n_cmp1_b2 = trn_e_cmp1_b2;
        trn_n_ctr1_b2 = trn_ctr1_b2;
        trn_n_new1_b2 = trn_new1_3_b2;
      end
      ITEM_DISC: begin
        trn_n_typ1_b2 = trn_disc_type_b2;
        trn_n_off1_b2 = trn_disc_off_b2;
        trn_n_cmp1_b2 = trn_disc_cmp_b2;
        trn_n_ctr1_b2 = trn_d_ctr_b2;
        trn_n_new1_b2 = 1'b1;
      end
      default: ;
    endcase
  end

  // Near encode of a new slot 1 target, against the offset of its branch
  wire trn_n_near1_b2 = (trn_src1_b2 == ITEM_DISC) ? trn_disc_near_b2 : trn_s1_near_b2;
  wire [AKB_BTB_S1_TGT_W-1:0] trn_n_disp1_b2 = (trn_src1_b2 == ITEM_DISC) ? trn_disc_disp_b2
                                                                         : trn_s1_disp_b2;

  wire [63:0] trn_n_entry_b2 = {
    trn_e_b2[AKB_BE_TAG_LSB+:AKB_BTB_TAG_W],
    trn_end4_b2,
    trn_n_v0_b2,
    trn_n_off0_b2,
    trn_n_tgt0_b2,
    trn_n_ctr0_b2,
    trn_n_cmp0_b2,
    trn_n_typ1_b2,
    trn_n_off1_b2,
    trn_n_tgt1_b2,
    trn_n_far1_b2,
    trn_n_cmp1_b2,
    trn_n_ctr1_b2
  };

  // A miss writes only an entry that holds a branch
  wire trn_btb_we_b2 = trn_bhit_b2 ?
      ((trn_n_entry_b2 != trn_bent_b2) | trn_n_new1_b2) :
      (trn_n_v0_b2 | (trn_n_typ1_b2 != AKB_BR_NONE));

  // ===========================================================================
  // B2: indirect rule
  // ===========================================================================
  wire [AKB_IND_TGT_W-1:0] trn_ie_tgt_b2 = trn_ient_b2[AKB_IE_TGT_LSB+:AKB_IND_TGT_W];
  wire [AKB_CTR_W-1:0] trn_ie_ctr_b2 = trn_ient_b2[AKB_IE_CTR_LSB+:AKB_CTR_W];
  wire [AKB_IND_TGT_W-1:0] trn_ind_tgt_b2 = trn_next_pc_b2[AKB_IND_TGT_W-1:0];

  wire trn_ind_go_b2 = ((trn_stype_b2[5:3] == AKB_BR_IJUMP) | (trn_stype_b2[5:3] == AKB_BR_ICALL))
                     & trn_taken_b2[1] & trn_ind_region_b2;

  reg [AKB_IND_ENTRY_W-1:0] trn_ind_entry_b2;

  always @* begin
    trn_ind_entry_b2 = trn_ient_b2;
    if (trn_ihit_b2) begin
      if (trn_ie_tgt_b2 == trn_ind_tgt_b2) begin
        if (trn_ie_ctr_b2 != CTR_MAX) begin
          trn_ind_entry_b2[AKB_IE_CTR_LSB+:AKB_CTR_W] = trn_ie_ctr_b2 + 1'b1;
        end
      end else if (trn_ie_ctr_b2 == {AKB_CTR_W{1'b0}}) begin
        trn_ind_entry_b2[AKB_IE_TGT_LSB+:AKB_IND_TGT_W] = trn_ind_tgt_b2;
      end else begin
        trn_ind_entry_b2[AKB_IE_CTR_LSB+:AKB_CTR_W] = trn_ie_ctr_b2 - 1'b1;
      end
    end else if (trn_ie_ctr_b2 == {AKB_CTR_W{1'b0}}) begin
      trn_ind_entry_b2 = {trn_ind_tag_b2, trn_ind_tgt_b2, {AKB_CTR_W{1'b0}}};
    end else begin
      trn_ind_entry_b2[AKB_IE_CTR_LSB+:AKB_CTR_W] = trn_ie_ctr_b2 - 1'b1;
    end
  end

  wire trn_ind_we_b2 = trn_ind_go_b2 & (trn_ind_entry_b2 != trn_ient_b2);

  // ===========================================================================
  // B2: lane record
  // ===========================================================================
  wire trn_need0_b2 = trn_valid_q & (|trn_src_b2);
  wire trn_need1_b2 = trn_valid_q & (|trn_train_b2);

  reg [AKB_TL_W-1:0] trn_lane_rec_b2;

  always @* begin
    trn_lane_rec_b2 = {AKB_TL_W{1'b0}};
    trn_lane_rec_b2[AKB_TL_VALID_BIT] = trn_valid_q;
    trn_lane_rec_b2[AKB_TL_NEED0_BIT] = trn_need0_b2;
    trn_lane_rec_b2[AKB_TL_NEED1_BIT] = trn_need1_b2;
    trn_lane_rec_b2[AKB_TL_BTB_WE_BIT] = trn_valid_q & trn_btb_we_b2;
    trn_lane_rec_b2[AKB_TL_IND_WE_BIT] = trn_valid_q & trn_ind_we_b2;
    trn_lane_rec_b2[AKB_TL_PC_LSB+:PC_W] = trn_pc_b2;
    trn_lane_rec_b2[AKB_TL_BST_ROW_LSB+:8] = trn_bst_row_b2;
    trn_lane_rec_b2[AKB_TL_W2D_ROW_LSB+:8] = trn_w2d_row_b2;
    trn_lane_rec_b2[AKB_TL_W1D_LANE_LSB+:AKB_W1D_LANE_W] = trn_w1d_lane_b2;
    trn_lane_rec_b2[AKB_TL_SRC_LSB+:3] = {3{trn_valid_q}} & trn_src_b2;
    trn_lane_rec_b2[AKB_TL_OFF_LSB+:12] = {trn_disc_off_b2, trn_soff_b2};
    trn_lane_rec_b2[AKB_TL_TAKEN_LSB+:3] = {trn_disc_taken_b2, trn_taken_b2};
    trn_lane_rec_b2[AKB_TL_TRAIN_LSB+:2] = {2{trn_valid_q}} & trn_train_b2;
    trn_lane_rec_b2[AKB_TL_WRONG_LSB+:2] = trn_wrong_b2;
    trn_lane_rec_b2[AKB_TL_GHIST_LSB+:AKB_UNFILT_W] = trn_ghist_b2;
    trn_lane_rec_b2[AKB_TL_LOOP_SV_LSB+:2] = {2{trn_valid_q}} & trn_loop_sv_b2;
    trn_lane_rec_b2[AKB_TL_LOOP_HIT_LSB+:2] = trn_slhit_b2;
    trn_lane_rec_b2[AKB_TL_LOOP_ID_LSB+:12] = trn_slid_b2;
    trn_lane_rec_b2[AKB_TL_LOOP_CNT_LSB+:20] = trn_loop_cnt_b2;
    trn_lane_rec_b2[AKB_TL_BTB_SET_LSB+:AKB_BTB_SET_W] = trn_btb_set_b2;
    trn_lane_rec_b2[AKB_TL_BTB_WAY_LSB+:2] = trn_bway_b2;
    trn_lane_rec_b2[AKB_TL_BTB_ALLOC_BIT] = ~trn_bhit_b2;
    trn_lane_rec_b2[AKB_TL_BTB_VWAYS_LSB+:4] = trn_bvld_b2;
    trn_lane_rec_b2[AKB_TL_BTB_ENTRY_LSB+:64] = trn_n_entry_b2;
    trn_lane_rec_b2[AKB_TL_BTB_S1NEW_BIT] = trn_n_new1_b2;
    trn_lane_rec_b2[AKB_TL_BTB_S1TGT_LSB+:PC_W] = trn_n_new1_b2 ? trn_next_pc_b2 : {PC_W{1'b0}};
    trn_lane_rec_b2[AKB_TL_BTB_S1NEAR_BIT] = trn_n_new1_b2 & trn_n_near1_b2;
    trn_lane_rec_b2[AKB_TL_BTB_S1DISP_LSB+:AKB_BTB_S1_TGT_W] =
        trn_n_new1_b2 ? trn_n_disp1_b2 : {AKB_BTB_S1_TGT_W{1'b0}};
    trn_lane_rec_b2[AKB_TL_IND_IDX_LSB+:AKB_IND_IDX_W] = trn_ind_idx_b2;
    trn_lane_rec_b2[AKB_TL_IND_ENTRY_LSB+:AKB_IND_ENTRY_W] = trn_ind_entry_b2;
    trn_lane_rec_b2[AKB_TL_SC_TRAIN_LSB+:2] = {2{trn_valid_q}} & trn_sc_train_b2;
    trn_lane_rec_b2[AKB_TL_SC_WRONG_LSB+:2] = trn_sc_wrong_b2;
    trn_lane_rec_b2[AKB_TL_SC_DIR_LSB+:2] = ~trn_neg_b2;
    trn_lane_rec_b2[AKB_TL_SC_SHORT_LSB+:AKB_SC_ROW_W] = trn_sc_short_b2;
    trn_lane_rec_b2[AKB_TL_SC_LONG_LSB+:AKB_SC_ROW_W] = trn_sc_long_b2;
  end

  assign trn_lane_b2 = trn_lane_rec_b2;
  assign trn_work_b2  = trn_valid_q & (trn_need0_b2 | trn_need1_b2 | (|trn_sc_train_b2)
                                       | (|trn_loop_sv_b2) | trn_btb_we_b2 | trn_ind_we_b2);

endmodule
