// =============================================================================
// akb_train_build.v
// Training job creation at retire
// =============================================================================

module akb_train_build #(
    parameter integer RS_DEPTH = 36
) (
    input wire clk,
    input wire rst_n,

    input wire [ 1:0] ctl_level,
    input wire [31:0] ctl_key0,
    input wire [31:0] ctl_key1,
    input wire        ctl_sweep,

    // Retire lanes
    input wire [  1:0] ftq_rt_valid,
    input wire         ftq_rt_hart,
    // Lane 1 always carries a SECOND
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [  3:0] ftq_rt_role,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [  7:0] ftq_rt_outcome,
    // Fetch, RAS and L0 fields of the entries play no part in training
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [683:0] ftq_rt_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [ 93:0] ftq_rt_next_pc,
    input wire [  1:0] ftq_rt_disc_valid,
    input wire [  7:0] ftq_rt_disc_off,
    input wire [  5:0] ftq_rt_disc_type,
    input wire [  1:0] ftq_rt_disc_cmp,
    input wire [  1:0] ftq_rt_disc_taken,
    input wire [  1:0] ftq_bdisc_rd,

    // Replica before the block on lane 0
    input wire [RS_DEPTH*8-1:0] hist_w1d_row_rt,
    input wire [  RS_DEPTH-1:0] hist_rs_valid_rt,
    input wire [  RS_DEPTH-1:0] hist_rs_out_rt,
    input wire [          10:0] hist_ghist_rt,
    input wire [          31:0] hist_path_rt,
    input wire [          39:0] hist_loop_cnt_rt,
    input wire [          15:0] hist_sc_short_rt,
    input wire [          15:0] hist_sc_long_rt,

    // Threshold after the commit of the cycle in which the job is created
    input wire [7:0] bfn_theta,

    // New job
    output wire                      trn_bld_valid_b2,
    output wire [8*RS_DEPTH+710-1:0] trn_bld_job_b2,
    output wire                      trn_bld_busy
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "akb_defs.vh"
  `include "akb_hash.vh"
  `include "akb_train_job.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PC_W = AKB_PC_W;
  localparam integer CE_W = AKB_CE_W;
  localparam integer RS_W = RS_DEPTH * AKB_W1D_ROW_W;
  localparam integer TR_W = AKB_TR_W;
  localparam integer TH_W = AKB_TH_W;
  localparam integer TL_W = AKB_TL_W;

  integer depth;

  // ===========================================================================
  // Retired blocks as captured
  // ===========================================================================
  wire [TR_W-1:0] trn_rt_raw[0:1];

  genvar lane;
  generate
    for (lane = 0; lane < AKB_LANES; lane = lane + 1) begin : g_raw
      wire [CE_W-1:0] trn_ce_rt = ftq_rt_entry[lane*CE_W+:CE_W];
      wire [CE_W-1:0] trn_s0_rt = trn_ce_rt >> AKB_CE_SLOT_LSB;
      wire [CE_W-1:0] trn_s1_rt = trn_ce_rt >> (AKB_CE_SLOT_LSB + AKB_CS_W);
      reg  [TR_W-1:0] trn_pack_rt;

      always @* begin
        trn_pack_rt = {TR_W{1'b0}};
        trn_pack_rt[AKB_TR_LEVEL_LSB+:2] = ctl_level;
        trn_pack_rt[AKB_TR_OUTCOME_LSB+:4] = ftq_rt_outcome[lane*4+:4];
        trn_pack_rt[AKB_TR_PC_LSB+:PC_W] = trn_ce_rt[AKB_CE_PC_LSB+:PC_W];
        trn_pack_rt[AKB_TR_NEXT_LSB+:PC_W] = ftq_rt_next_pc[lane*PC_W+:PC_W];
        trn_pack_rt[AKB_TR_BHIT_BIT] = trn_ce_rt[AKB_CE_BHIT_BIT];
        trn_pack_rt[AKB_TR_BWAY_LSB+:2] = trn_ce_rt[AKB_CE_BWAY_LSB+:2];
        trn_pack_rt[AKB_TR_BVLD_LSB+:4] = trn_ce_rt[AKB_CE_BVLD_LSB+:4];
        trn_pack_rt[AKB_TR_BENT_LSB+:64] = trn_ce_rt[AKB_CE_BENT_LSB+:64];
        trn_pack_rt[AKB_TR_IHIT_BIT] = trn_ce_rt[AKB_CE_IHIT_BIT];
        trn_pack_rt[AKB_TR_IENT_LSB+:34] = trn_ce_rt[AKB_CE_IENT_LSB+:34];
        trn_pack_rt[AKB_TR_SV_LSB+:2] = {trn_s1_rt[AKB_CS_VALID_BIT], trn_s0_rt[AKB_CS_VALID_BIT]};
        trn_pack_rt[AKB_TR_STYPE_LSB+:6] = {
          trn_s1_rt[AKB_CS_TYPE_LSB+:3], trn_s0_rt[AKB_CS_TYPE_LSB+:3]
        };
        trn_pack_rt[AKB_TR_SOFF_LSB+:8] = {
          trn_s1_rt[AKB_CS_OFF_LSB+:4], trn_s0_rt[AKB_CS_OFF_LSB+:4]
        };
        trn_pack_rt[AKB_TR_SSTAT_LSB+:4] = {
          trn_s1_rt[AKB_CS_STAT_LSB+:2], trn_s0_rt[AKB_CS_STAT_LSB+:2]
        };
        trn_pack_rt[AKB_TR_SSUM_LSB+:2*AKB_SUM_W] = {
          trn_s1_rt[AKB_CS_SUM_LSB+:AKB_SUM_W], trn_s0_rt[AKB_CS_SUM_LSB+:AKB_SUM_W]
        };
        trn_pack_rt[AKB_TR_SLHIT_LSB+:2] = {trn_s1_rt[AKB_CS_LHIT_BIT], trn_s0_rt[AKB_CS_LHIT_BIT]};
        trn_pack_rt[AKB_TR_SLID_LSB+:12] = {
          trn_s1_rt[AKB_CS_LID_LSB+:6], trn_s0_rt[AKB_CS_LID_LSB+:6]
        };
        trn_pack_rt[AKB_TR_DISC_V_BIT] = ftq_rt_disc_valid[lane];
        trn_pack_rt[AKB_TR_DISC_OFF_LSB+:4] = ftq_rt_disc_off[lane*4+:4];
        trn_pack_rt[AKB_TR_DISC_TYPE_LSB+:3] = ftq_rt_disc_type[lane*3+:3];
        trn_pack_rt[AKB_TR_DISC_CMP_BIT] = ftq_rt_disc_cmp[lane];
        trn_pack_rt[AKB_TR_DISC_TAKEN_BIT] = ftq_rt_disc_taken[lane];
        // Loop counts come lane-major for the blocks of the transfer
        trn_pack_rt[AKB_TR_LOOP_CNT_LSB+:20] = hist_loop_cnt_rt[lane*20+:20];
        trn_pack_rt[AKB_TR_SCS_LSB+:2] = {trn_s1_rt[AKB_CS_SCS_BIT], trn_s0_rt[AKB_CS_SCS_BIT]};
        trn_pack_rt[AKB_TR_SCC_LSB+:2] = {trn_s1_rt[AKB_CS_SCC_BIT], trn_s0_rt[AKB_CS_SCC_BIT]};
        // Corrector rows of the block, from the replica before its own update
        trn_pack_rt[AKB_TR_SC_SHORT_LSB+:AKB_SC_ROW_W] = hist_sc_short_rt[lane*AKB_SC_ROW_W+:AKB_SC_ROW_W];
        trn_pack_rt[AKB_TR_SC_LONG_LSB+:AKB_SC_ROW_W] = hist_sc_long_rt[lane*AKB_SC_ROW_W+:AKB_SC_ROW_W];
      end

      assign trn_rt_raw[lane] = trn_pack_rt;
    end
  endgenerate

  wire [TH_W-1:0] trn_rt_hraw = {
    hist_w1d_row_rt, hist_rs_out_rt, hist_rs_valid_rt, hist_path_rt, hist_ghist_rt
  };

  // ===========================================================================
  // Retire kinds
  // ===========================================================================
  wire trn_take_rt = ftq_rt_valid[0] & ~ftq_rt_entry[AKB_CE_BLANK_BIT] & ~ctl_sweep;
  wire [1:0] trn_role_rt = ftq_rt_role[1:0];
  wire trn_bdisc_own_rt = ftq_bdisc_rd[ftq_rt_hart];

  reg [1:0] trn_held_q;
  reg [1:0] trn_orphan_q;

  wire trn_first_rt = trn_take_rt & (trn_role_rt == AKB_ROLE_FIRST);
  wire trn_pair_rt = trn_first_rt & ftq_rt_valid[1];
  wire trn_hold_rt = trn_first_rt & ~ftq_rt_valid[1] & ~trn_bdisc_own_rt;
  wire trn_second_rt = trn_take_rt & (trn_role_rt == AKB_ROLE_SECOND) & trn_held_q[ftq_rt_hart]
                     & ~trn_orphan_q[ftq_rt_hart];

  // A FIRST whose SECOND is discarded in its own retire cycle trains alone
  wire trn_alone_rt = trn_take_rt & ~trn_pair_rt & ~trn_hold_rt & (trn_role_rt != AKB_ROLE_SECOND);
  wire trn_form_rt = trn_alone_rt | trn_pair_rt | trn_second_rt;

  // A held part whose SECOND was discarded forms a job of A alone at once,
  // hart 0 first. It goes ahead of the skid register and of the retire.
  wire [1:0] trn_waiting_rt = (trn_orphan_q | (ftq_bdisc_rd & trn_held_q)) & {2{~ctl_sweep}};
  wire trn_orphan_hart_rt = ~trn_waiting_rt[0];
  wire trn_orphan_form_rt = |trn_waiting_rt;

  reg trn_skid_valid_q;
  wire trn_skid_form_rt = trn_skid_valid_q & ~trn_orphan_form_rt & ~ctl_sweep;
  wire trn_skid_load_rt = trn_form_rt & (trn_orphan_form_rt | trn_skid_valid_q);
  wire trn_direct_rt = trn_form_rt & ~trn_skid_load_rt;

  // ===========================================================================
  // Held parts, one per hart
  // ===========================================================================
  reg [TR_W-1:0] trn_held_raw_q[0:1];
  reg [TH_W-1:0] trn_held_hraw_q[0:1];

  genvar hart;
  generate
    for (hart = 0; hart < AKB_HARTS; hart = hart + 1) begin : g_held
      wire trn_here = (ftq_rt_hart == hart[0]);
      wire trn_set = trn_hold_rt & trn_here;
      wire trn_formed = trn_orphan_form_rt & (trn_orphan_hart_rt == hart[0]);
      wire trn_clear = ctl_sweep | trn_formed | (trn_second_rt & trn_here);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          trn_held_q[hart]   <= 1'b0;
          trn_orphan_q[hart] <= 1'b0;
        end else if (trn_set) begin
          trn_held_q[hart]   <= 1'b1;
          trn_orphan_q[hart] <= 1'b0;
        end else if (trn_clear) begin
          trn_held_q[hart]   <= 1'b0;
          trn_orphan_q[hart] <= 1'b0;
        end else begin
          trn_orphan_q[hart] <= trn_waiting_rt[hart];
        end
      end

      always @(posedge clk) begin
        if (trn_set) begin
          trn_held_raw_q[hart]  <= trn_rt_raw[0];
          trn_held_hraw_q[hart] <= trn_rt_hraw;
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Retire job and skid register
  // ===========================================================================
  // A retire job that cannot be created in its own cycle waits here with the
  // replica before its blocks, because the replica moves on at every retire.
  wire            trn_two_new_rt = trn_pair_rt | trn_second_rt;
  wire [TR_W-1:0] trn_lane0_new_rt = trn_second_rt ? trn_held_raw_q[ftq_rt_hart] : trn_rt_raw[0];
  wire [TR_W-1:0] trn_lane1_new_rt = trn_second_rt ? trn_rt_raw[0] : trn_rt_raw[1];
  wire [TH_W-1:0] trn_hraw_new_rt = trn_second_rt ? trn_held_hraw_q[ftq_rt_hart] : trn_rt_hraw;

  reg             trn_skid_pair_q;
  reg             trn_skid_hart_q;
  reg  [TR_W-1:0] trn_skid_lane0_q;
  reg  [TR_W-1:0] trn_skid_lane1_q;
  reg  [TH_W-1:0] trn_skid_hraw_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trn_skid_valid_q <= 1'b0;
    end else begin
      trn_skid_valid_q <= ~ctl_sweep & (trn_skid_load_rt | (trn_skid_valid_q & trn_orphan_form_rt));
    end
  end

  always @(posedge clk) begin
    if (trn_skid_load_rt) begin
      trn_skid_pair_q  <= trn_two_new_rt;
      trn_skid_hart_q  <= ftq_rt_hart;
      trn_skid_lane0_q <= trn_lane0_new_rt;
      trn_skid_lane1_q <= trn_lane1_new_rt;
      trn_skid_hraw_q  <= trn_hraw_new_rt;
    end
  end

  // ===========================================================================
  // B1: capture
  // ===========================================================================
  wire trn_valid_rt = trn_orphan_form_rt | trn_skid_form_rt | trn_direct_rt;
  wire [     1:0] trn_lanes_rt = trn_orphan_form_rt ? 2'b01
                               : trn_skid_form_rt ? {trn_skid_pair_q, 1'b1}
                               : {trn_two_new_rt & trn_direct_rt, trn_direct_rt};
  wire            trn_hart_rt = trn_orphan_form_rt ? trn_orphan_hart_rt
                              : trn_skid_form_rt ? trn_skid_hart_q : ftq_rt_hart;

  wire [TR_W-1:0] trn_lane0_rt = trn_orphan_form_rt ? trn_held_raw_q[trn_orphan_hart_rt]
                               : trn_skid_form_rt ? trn_skid_lane0_q : trn_lane0_new_rt;
  wire [TR_W-1:0] trn_lane1_rt = trn_skid_form_rt ? trn_skid_lane1_q : trn_lane1_new_rt;
  wire [TH_W-1:0] trn_hraw_rt = trn_orphan_form_rt ? trn_held_hraw_q[trn_orphan_hart_rt]
                              : trn_skid_form_rt ? trn_skid_hraw_q : trn_hraw_new_rt;

  reg trn_valid_b1;
  reg [1:0] trn_lanes_b1;
  reg trn_hart_b1;
  reg [TR_W-1:0] trn_lane0_b1;
  reg [TR_W-1:0] trn_lane1_b1;
  reg [TH_W-1:0] trn_hraw_b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trn_valid_b1 <= 1'b0;
      trn_lanes_b1 <= 2'b00;
    end else begin
      trn_valid_b1 <= trn_valid_rt;
      trn_lanes_b1 <= trn_lanes_rt;
    end
  end

  always @(posedge clk) begin
    if (trn_valid_rt) begin
      trn_hart_b1  <= trn_hart_rt;
      trn_lane0_b1 <= trn_lane0_rt;
      trn_lane1_b1 <= trn_lane1_rt;
      trn_hraw_b1  <= trn_hraw_rt;
    end
  end

  // ===========================================================================
  // B1: history of B
  // ===========================================================================
  // B's unfiltered terms see A's resolved conditional slots with their retire
  // outcomes, slot 0 first, as the replica takes them.
  wire [AKB_UNFILT_W-1:0] trn_ghist_a_b1 = trn_hraw_b1[AKB_TH_GHIST_LSB+:AKB_UNFILT_W];
  wire [31:0] trn_path_b1 = trn_hraw_b1[AKB_TH_PATH_LSB+:32];
  wire [1:0] trn_a_sv_b1 = trn_lane0_b1[AKB_TR_SV_LSB+:2];
  wire [5:0] trn_a_type_b1 = trn_lane0_b1[AKB_TR_STYPE_LSB+:6];
  wire [3:0] trn_a_out_b1 = trn_lane0_b1[AKB_TR_OUTCOME_LSB+:4];

  reg [AKB_UNFILT_W-1:0] trn_ghist_b_b1;
  integer slot;

  always @* begin
    trn_ghist_b_b1 = trn_ghist_a_b1;
    for (slot = 0; slot < AKB_SLOTS; slot = slot + 1) begin
      if (trn_a_sv_b1[slot] && (trn_a_type_b1[slot*3+:3] == AKB_BR_COND)
          && trn_a_out_b1[slot*2+1]) begin
        trn_ghist_b_b1 = {trn_ghist_b_b1[AKB_UNFILT_W-2:0], trn_a_out_b1[slot*2]};
      end
    end
  end

  wire [AKB_KEY_W-1:0] trn_key_b1 = trn_hart_b1 ? ctl_key1 : ctl_key0;

  // ===========================================================================
  // B2: lanes
  // ===========================================================================
  wire [          1:0] trn_lane_work_b2;
  wire [     TL_W-1:0] trn_lane_b2                                    [0:1];

  akb_train_lane #(
      .RS_DEPTH(RS_DEPTH)
  ) u_lane_a (
      .clk         (clk),
      .rst_n       (rst_n),
      .trn_valid_b1(trn_lanes_b1[0]),
      .trn_raw_b1  (trn_lane0_b1),
      .trn_ghist_b1(trn_ghist_a_b1),
      .trn_path_b1 (trn_path_b1),
      .trn_key_b1  (trn_key_b1),
      .trn_hart_b1 (trn_hart_b1),
      .bfn_theta   (bfn_theta),
      .trn_lane_b2 (trn_lane_b2[0]),
      .trn_work_b2 (trn_lane_work_b2[0])
  );

  akb_train_lane #(
      .RS_DEPTH(RS_DEPTH)
  ) u_lane_b (
      .clk         (clk),
      .rst_n       (rst_n),
      .trn_valid_b1(trn_lanes_b1[1]),
      .trn_raw_b1  (trn_lane1_b1),
      .trn_ghist_b1(trn_ghist_b_b1),
      .trn_path_b1 (trn_path_b1),
      .trn_key_b1  (trn_key_b1),
      .trn_hart_b1 (trn_hart_b1),
      .bfn_theta   (bfn_theta),
      .trn_lane_b2 (trn_lane_b2[1]),
      .trn_work_b2 (trn_lane_work_b2[1])
  );

  // ===========================================================================
  // B2: shared fields
  // ===========================================================================
  reg                trn_valid_b2;
  reg                trn_hart_b2;
  reg [RS_DEPTH-1:0] trn_rs_valid_b2;
  reg [RS_DEPTH-1:0] trn_rs_out_b2;
  reg [    RS_W-1:0] trn_w1d_row_b2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trn_valid_b2 <= 1'b0;
    end else begin
      trn_valid_b2 <= trn_valid_b1;
    end
  end

  always @(posedge clk) begin
    if (trn_valid_b1) begin
      trn_hart_b2     <= trn_hart_b1;
      trn_rs_valid_b2 <= trn_hraw_b1[AKB_TH_RS_VALID_LSB+:RS_DEPTH];
      trn_rs_out_b2   <= trn_hraw_b1[AKB_TH_RS_OUT_LSB+:RS_DEPTH];
      trn_w1d_row_b2  <= trn_hraw_b1[AKB_TH_W1D_ROW_LSB+:RS_W];
    end
  end

  reg [RS_DEPTH*AKB_W1D_WORD_W-1:0] trn_w1d_word_b2;

  always @* begin
    for (depth = 0; depth < RS_DEPTH; depth = depth + 1) begin
      trn_w1d_word_b2[depth*AKB_W1D_WORD_W+:AKB_W1D_WORD_W] =
          akb_w1d_word(trn_w1d_row_b2[depth*AKB_W1D_ROW_W+:AKB_W1D_ROW_W]);
    end
  end

  // B's BTB write compared with A's, for the skip of a repeated write
  wire [TL_W-1:0] trn_a_rec_b2 = trn_lane_b2[0];
  wire [TL_W-1:0] trn_b_rec_b2 = trn_lane_b2[1];
  wire trn_btb_same_b2 = trn_a_rec_b2[AKB_TL_BTB_WE_BIT] & trn_b_rec_b2[AKB_TL_BTB_WE_BIT]
                       & (trn_a_rec_b2[AKB_TL_PC_LSB+:PC_W] == trn_b_rec_b2[AKB_TL_PC_LSB+:PC_W])
                       & (trn_a_rec_b2[AKB_TL_BTB_SET_LSB+:AKB_TL_BTB_W]
                          == trn_b_rec_b2[AKB_TL_BTB_SET_LSB+:AKB_TL_BTB_W]);

  // ===========================================================================
  // B2: job record
  // ===========================================================================
  reg [AKB_TJ_W-1:0] trn_job_b2;

  always @* begin
    trn_job_b2 = {AKB_TJ_W{1'b0}};
    trn_job_b2[0+:TL_W] = trn_a_rec_b2;
    trn_job_b2[TL_W+:TL_W] = trn_b_rec_b2;
    trn_job_b2[AKB_TJ_HART_BIT] = trn_hart_b2;
    trn_job_b2[AKB_TJ_BTB_SAME_BIT] = trn_btb_same_b2;
    trn_job_b2[AKB_TJ_NEED0_BIT] = trn_a_rec_b2[AKB_TL_NEED0_BIT] | trn_b_rec_b2[AKB_TL_NEED0_BIT];
    // The corrector rows come with the weight read
    trn_job_b2[AKB_TJ_NEED1_BIT] = trn_a_rec_b2[AKB_TL_NEED1_BIT] | trn_b_rec_b2[AKB_TL_NEED1_BIT]
        | (|trn_a_rec_b2[AKB_TL_SC_TRAIN_LSB+:2]) | (|trn_b_rec_b2[AKB_TL_SC_TRAIN_LSB+:2]);
    trn_job_b2[AKB_TJ_RS_VALID_LSB+:RS_DEPTH] = trn_rs_valid_b2;
    trn_job_b2[AKB_TJ_RS_OUT_LSB+:RS_DEPTH] = trn_rs_out_b2;
    trn_job_b2[AKB_TJ_W1D_WORD_LSB+:RS_DEPTH*AKB_W1D_WORD_W] = trn_w1d_word_b2;
  end

  assign trn_bld_valid_b2 = trn_valid_b2 & (|trn_lane_work_b2);
  assign trn_bld_job_b2 = trn_job_b2;
  assign trn_bld_busy = trn_skid_valid_q | trn_valid_b1 | trn_valid_b2 | (|trn_held_q);

endmodule
