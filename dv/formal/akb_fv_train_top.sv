// =============================================================================
// akb_fv_train_top.sv
// Train-once proof on the FTQ and training unit
// =============================================================================

module akb_fv_train_top #(
    parameter int FTQ_DEPTH    = 4,
    parameter int RS_DEPTH     = 4,
    parameter bit CHECK_RETIRE = 1'b1,
    parameter bit CHECK_JOBS   = 1'b1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   ctl_two_hart,
    input logic [            1:0] ctl_level,

    input logic [            1:0] fetch_stall_i,
    input logic                   dec_valid_i,
    input logic                   dec_hart_i,
    input logic [            5:0] dec_ftq_idx_i,
    input logic [            3:0] dec_offset_i,
    input logic                   dec_kind_i,
    input logic [           47:0] dec_next_pc_i,
    input logic                   dec_call_i,
    input logic                   dec_compressed_i,
    input logic                   exe_valid_i,
    input logic                   exe_hart_i,
    input logic [            5:0] exe_ftq_idx_i,
    input logic [            3:0] exe_offset_i,
    input logic                   exe_taken_i,
    input logic [           47:0] exe_next_pc_i,
    input logic [            2:0] exe_type_i,
    input logic                   exe_compressed_i,
    input logic [            1:0] ret_valid_i,
    input logic                   ret_hart_i,
    input logic [           11:0] ret_ftq_idx_i,
    input logic [            7:0] ret_outcome_i,

    input logic [            1:0] pipe_cmt_valid,
    input logic                   pipe_cmt_hart,
    input logic [          683:0] pipe_cmt_entry,

    input logic [ RS_DEPTH*8-1:0] hist_w1d_row_rt,
    input logic [   RS_DEPTH-1:0] hist_rs_valid_rt,
    input logic [   RS_DEPTH-1:0] hist_rs_out_rt,
    input logic [           10:0] hist_ghist_rt,
    input logic [           31:0] hist_path_rt,
    input logic [           39:0] hist_loop_cnt_rt,
    input logic [           15:0] hist_sc_short_rt,
    input logic [           15:0] hist_sc_long_rt,
    input logic [            7:0] bfn_theta,
    input logic [            5:0] bfn_tc,
    input logic                   bfn_rd0_grant,
    input logic [           63:0] bfn_bst_rdata_tr,
    input logic [          335:0] bfn_w2d_rdata_tr,
    input logic                   bfn_rd1_grant,
    input logic [RS_DEPTH*56-1:0] bfn_w1d_rdata_tr,
    input logic [            7:0] sc_theta,
    input logic [            5:0] sc_tc,
    input logic [           47:0] sc_bias_rdata_tr,
    input logic [           23:0] sc_short_rdata_tr,
    input logic [           23:0] sc_long_rdata_tr,
    input logic                   btb_wr_ready,
    input logic                   ind_wr_ready
);

  `include "akb_defs.vh"

  localparam int CE_W = AKB_CE_W;
  localparam int CS_W = AKB_CS_W;

  logic [ 11:0] ftq_free;
  logic [ 11:0] ftq_tail_idx;
  logic [ 11:0] ftq_head_idx;
  logic [  1:0] ftq_rd_valid_rd;
  logic [  1:0] ftq_rd_all_rd;
  logic [  1:0] ftq_rd_exe_rd;
  logic [ 11:0] ftq_rd_idx_rd;
  logic [  7:0] ftq_rd_off_rd;
  logic [  1:0] ftq_rd_taken_rd;
  logic [  5:0] ftq_rd_type_rd;
  logic [  1:0] ftq_bdisc_rd;
  logic [  1:0] ftq_rt_valid;
  logic         ftq_rt_hart;
  logic [ 11:0] ftq_rt_idx;
  logic [  3:0] ftq_rt_role;
  logic [  7:0] ftq_rt_outcome;
  logic [683:0] ftq_rt_entry;
  logic [ 93:0] ftq_rt_next_pc;
  logic [  1:0] ftq_rt_disc_valid;
  logic [  7:0] ftq_rt_disc_off;
  logic [  5:0] ftq_rt_disc_type;
  logic [  1:0] ftq_rt_disc_cmp;
  logic [  1:0] ftq_rt_disc_taken;
  logic         trn_drop;
  logic         trn_empty;
  logic [  1:0] trn_bfn_bst_we;
  logic [ 15:0] trn_bfn_bst_wrow;
  logic [  3:0] pipe_cmt_role;

  // A committed pair is FIRST and SECOND, a single block ALONE
  assign pipe_cmt_role = pipe_cmt_valid[1] ? {AKB_ROLE_SECOND, AKB_ROLE_FIRST} : {AKB_ROLE_ALONE, AKB_ROLE_ALONE};

  // ==========================================================================
  // Units
  // ==========================================================================

  akb_ftq #(
      .FTQ_DEPTH(FTQ_DEPTH)
  ) u_ftq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_ready           (rst_n),
      .ctl_two_hart        (ctl_two_hart),
      .fetch_valid_o       (),
      .fetch_hart_o        (),
      .fetch_ftq_idx_o     (),
      .fetch_role_o        (),
      .fetch_pc_o          (),
      .fetch_end_o         (),
      .fetch_cross_o       (),
      .fetch_slot_valid_o  (),
      .fetch_slot_offset_o (),
      .fetch_slot_taken_o  (),
      .fetch_next_pc_o     (),
      .fetch_stall_i       (fetch_stall_i),
      .dec_valid_i         (dec_valid_i),
      .dec_hart_i          (dec_hart_i),
      .dec_ftq_idx_i       (dec_ftq_idx_i),
      .dec_offset_i        (dec_offset_i),
      .dec_kind_i          (dec_kind_i),
      .dec_next_pc_i       (dec_next_pc_i),
      .dec_call_i          (dec_call_i),
      .dec_compressed_i    (dec_compressed_i),
      .exe_valid_i         (exe_valid_i),
      .exe_hart_i          (exe_hart_i),
      .exe_ftq_idx_i       (exe_ftq_idx_i),
      .exe_offset_i        (exe_offset_i),
      .exe_taken_i         (exe_taken_i),
      .exe_next_pc_i       (exe_next_pc_i),
      .exe_type_i          (exe_type_i),
      .exe_compressed_i    (exe_compressed_i),
      .ret_valid_i         (ret_valid_i),
      .ret_hart_i          (ret_hart_i),
      .ret_ftq_idx_i       (ret_ftq_idx_i),
      .ret_outcome_i       (ret_outcome_i),
      .pipe_cmt_valid      (pipe_cmt_valid),
      .pipe_cmt_hart       (pipe_cmt_hart),
      .pipe_cmt_role       (pipe_cmt_role),
      .pipe_cmt_entry      (pipe_cmt_entry),
      .ftq_free            (ftq_free),
      .ftq_tail_idx        (ftq_tail_idx),
      .ftq_head_idx        (ftq_head_idx),
      .ftq_nonblank        (),
      .ftq_empty           (),
      .ftq_rd_valid_rd     (ftq_rd_valid_rd),
      .ftq_rd_all_rd       (ftq_rd_all_rd),
      .ftq_rd_exe_rd       (ftq_rd_exe_rd),
      .ftq_rd_idx_rd       (ftq_rd_idx_rd),
      .ftq_rd_off_rd       (ftq_rd_off_rd),
      .ftq_rd_taken_rd     (ftq_rd_taken_rd),
      .ftq_rd_type_rd      (ftq_rd_type_rd),
      .ftq_rd_next_pc_rd   (),
      .ftq_rd_ckpt_valid_rd(),
      .ftq_rd_ras_ptr_rd   (),
      .ftq_rd_ras_top_rd   (),
      .ftq_rd_ras_op_rd    (),
      .ftq_rd_ras_push_rd  (),
      .ftq_bdisc_rd        (ftq_bdisc_rd),
      .ftq_rt_valid        (ftq_rt_valid),
      .ftq_rt_hart         (ftq_rt_hart),
      .ftq_rt_idx          (ftq_rt_idx),
      .ftq_rt_role         (ftq_rt_role),
      .ftq_rt_outcome      (ftq_rt_outcome),
      .ftq_rt_entry        (ftq_rt_entry),
      .ftq_rt_next_pc      (ftq_rt_next_pc),
      .ftq_rt_disc_valid   (ftq_rt_disc_valid),
      .ftq_rt_disc_off     (ftq_rt_disc_off),
      .ftq_rt_disc_type    (ftq_rt_disc_type),
      .ftq_rt_disc_cmp     (ftq_rt_disc_cmp),
      .ftq_rt_disc_taken   (ftq_rt_disc_taken),
      .ftq_events          ()
  );

  akb_train #(
      .FTQ_DEPTH(FTQ_DEPTH),
      .RS_DEPTH (RS_DEPTH)
  ) u_train (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctl_level          (ctl_level),
      .ctl_key0           (32'd0),
      .ctl_key1           (32'd0),
      .ctl_sweep          (1'b0),
      .ctl_two_hart       (ctl_two_hart),
      .ftq_rt_valid       (ftq_rt_valid),
      .ftq_rt_hart        (ftq_rt_hart),
      .ftq_rt_idx         (ftq_rt_idx),
      .ftq_rt_role        (ftq_rt_role),
      .ftq_rt_outcome     (ftq_rt_outcome),
      .ftq_rt_entry       (ftq_rt_entry),
      .ftq_rt_next_pc     (ftq_rt_next_pc),
      .ftq_rt_disc_valid  (ftq_rt_disc_valid),
      .ftq_rt_disc_off    (ftq_rt_disc_off),
      .ftq_rt_disc_type   (ftq_rt_disc_type),
      .ftq_rt_disc_cmp    (ftq_rt_disc_cmp),
      .ftq_rt_disc_taken  (ftq_rt_disc_taken),
      .ftq_bdisc_rd       (ftq_bdisc_rd),
      .hist_w1d_row_rt    (hist_w1d_row_rt),
      .hist_rs_valid_rt   (hist_rs_valid_rt),
      .hist_rs_out_rt     (hist_rs_out_rt),
      .hist_ghist_rt      (hist_ghist_rt),
      .hist_path_rt       (hist_path_rt),
      .hist_loop_cnt_rt   (hist_loop_cnt_rt),
      .hist_sc_short_rt   (hist_sc_short_rt),
      .hist_sc_long_rt    (hist_sc_long_rt),
      .bfn_theta          (bfn_theta),
      .bfn_tc             (bfn_tc),
      .bfn_rd0_grant      (bfn_rd0_grant),
      .bfn_bst_rdata_tr   (bfn_bst_rdata_tr),
      .bfn_rd1_grant      (bfn_rd1_grant),
      .bfn_w2d_rdata_tr   (bfn_w2d_rdata_tr),
      .bfn_w1d_rdata_tr   (bfn_w1d_rdata_tr),
      .sc_theta           (sc_theta),
      .sc_tc              (sc_tc),
      .sc_bias_rdata_tr   (sc_bias_rdata_tr),
      .sc_short_rdata_tr  (sc_short_rdata_tr),
      .sc_long_rdata_tr   (sc_long_rdata_tr),
      .btb_wr_ready       (btb_wr_ready),
      .ind_wr_ready       (ind_wr_ready),
      .trn_level_high     (),
      .trn_empty          (trn_empty),
      .trn_drop           (trn_drop),
      .trn_bfn_rd0_valid  (),
      .trn_bfn_bst_rvalid (),
      .trn_bfn_bst_row    (),
      .trn_bfn_rd1_valid  (),
      .trn_bfn_w2d_rvalid (),
      .trn_bfn_w2d_row    (),
      .trn_bfn_w1d_word   (),
      .trn_bfn_bst_we     (trn_bfn_bst_we),
      .trn_bfn_bst_wrow   (trn_bfn_bst_wrow),
      .trn_bfn_bst_wdata  (),
      .trn_bfn_bst_wmask  (),
      .trn_bfn_w2d_we     (),
      .trn_bfn_w2d_wrow   (),
      .trn_bfn_w2d_wdata  (),
      .trn_bfn_w1d_we     (),
      .trn_bfn_w1d_wword  (),
      .trn_bfn_w1d_wdata  (),
      .trn_bfn_w1d_wmask  (),
      .trn_bfn_theta_we   (),
      .trn_bfn_theta      (),
      .trn_bfn_tc         (),
      .trn_sc_rvalid      (),
      .trn_sc_bias_row    (),
      .trn_sc_short_row   (),
      .trn_sc_long_row    (),
      .trn_sc_we          (),
      .trn_sc_wbias_row   (),
      .trn_sc_wshort_row  (),
      .trn_sc_wlong_row   (),
      .trn_sc_bias_wdata  (),
      .trn_sc_short_wdata (),
      .trn_sc_long_wdata  (),
      .trn_sc_theta_we    (),
      .trn_sc_theta       (),
      .trn_sc_tc          (),
      .trn_loop_valid     (),
      .trn_loop_hart      (),
      .trn_loop_slot_valid(),
      .trn_loop_pc        (),
      .trn_loop_taken     (),
      .trn_loop_hit       (),
      .trn_loop_id        (),
      .trn_loop_hot       (),
      .trn_loop_cnt       (),
      .trn_loop_alloc     (),
      .trn_btb_valid      (),
      .trn_btb_set        (),
      .trn_btb_way        (),
      .trn_btb_alloc      (),
      .trn_btb_valid_ways (),
      .trn_btb_entry      (),
      .trn_btb_pc         (),
      .trn_btb_s1_new     (),
      .trn_btb_s1_target  (),
      .trn_btb_s1_near    (),
      .trn_btb_s1_disp    (),
      .trn_ind_valid      (),
      .trn_ind_idx        (),
      .trn_ind_entry      (),
      .trn_events         ()
  );

  // ==========================================================================
  // Input rules
  // ==========================================================================

  logic       first_q = 1'b1;
  logic       two_hart_q;
  logic [1:0] level_q;
  logic [2:0] accept_q[2];
  logic [1:0] started_q;

  always_ff @(posedge clk) begin
    first_q    <= 1'b0;
    two_hart_q <= ctl_two_hart;
    level_q    <= ctl_level;
  end

  for (genvar hart = 0; hart < 2; hart++) begin : g_accept
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        accept_q[hart]  <= 3'd0;
        started_q[hart] <= 1'b0;
      end else begin
        accept_q[hart] <= {accept_q[hart][1:0], ftq_rd_valid_rd[hart]};
        if (ftq_rd_valid_rd[hart]) started_q[hart] <= 1'b1;
      end
    end
  end

  // The run starts in reset with fixed settings. Levels other than BASE make
  // every retired block with a resolved conditional slot create a job.
  always @(posedge clk) begin
    if (first_q) asm_reset_first : assume (!rst_n);
    if (!first_q) begin
      asm_mode_fixed : assume (ctl_two_hart == two_hart_q);
      asm_level_fixed : assume (ctl_level == level_q);
    end
    asm_level : assume (ctl_level == AKB_LVL_NEURAL || ctl_level == AKB_LVL_LOOP);
    if (!ctl_two_hart) begin
      asm_one_dec : assume (!dec_valid_i || !dec_hart_i);
      asm_one_exe : assume (!exe_valid_i || !exe_hart_i);
      asm_one_ret : assume (!ret_valid_i[0] || !ret_hart_i);
    end
    if (!rst_n) begin
      asm_reset_cmt : assume (pipe_cmt_valid == 2'b00);
      asm_reset_dec : assume (!dec_valid_i);
      asm_reset_exe : assume (!exe_valid_i);
      asm_reset_ret : assume (ret_valid_i == 2'b00);
    end
  end

  // Commit bus of the pipeline: free entries for its lanes, a hart started
  // by a redirect, and no block of a hart within three cycles of its
  // accepted redirect. Lane 1 goes only with lane 0, and a blank pair holds
  // only blank blocks.
  always @(posedge clk) begin
    asm_cmt_lane : assume (!pipe_cmt_valid[1] || pipe_cmt_valid[0]);
    asm_ret_lane : assume (!ret_valid_i[1] || ret_valid_i[0]);
    if (rst_n && pipe_cmt_valid[0]) begin
      asm_cmt_hart : assume (ctl_two_hart || !pipe_cmt_hart);
      asm_cmt_started : assume (started_q[pipe_cmt_hart]);
      asm_cmt_free : assume (ftq_free[pipe_cmt_hart*6+:6] >= 6'(pipe_cmt_valid[0]) + 6'(pipe_cmt_valid[1]));
      asm_cmt_quiet : assume (!ftq_rd_valid_rd[pipe_cmt_hart] && accept_q[pipe_cmt_hart] == 3'd0);
      if (pipe_cmt_valid[1])
        asm_cmt_blank : assume (pipe_cmt_entry[CE_W+AKB_CE_BLANK_BIT] == pipe_cmt_entry[AKB_CE_BLANK_BIT]);
      else
        asm_cmt_empty : assume (pipe_cmt_entry[CE_W+:CE_W] == '0);
    end
  end

  // Commit entry layout. A block that is not blank starts with a reached
  // conditional slot 0 whose status changes with the predicted outcome, so
  // that it has status work.
  for (genvar lane = 0; lane < 2; lane++) begin : g_layout
    logic [CS_W-1:0] slot0;
    logic [CS_W-1:0] slot1;

    assign slot0 = pipe_cmt_entry[lane*CE_W+AKB_CE_SLOT_LSB+:CS_W];
    assign slot1 = pipe_cmt_entry[lane*CE_W+AKB_CE_SLOT_LSB+CS_W+:CS_W];

    always @(posedge clk) begin
      if (rst_n && pipe_cmt_valid[lane]) begin
        if (pipe_cmt_entry[lane*CE_W+AKB_CE_BLANK_BIT]) begin
          asm_blank_slots : assume (slot0 == '0 && slot1 == '0);
        end else begin
          asm_s0_valid : assume (slot0[AKB_CS_VALID_BIT] && slot0[AKB_CS_REACH_BIT]);
          asm_s0_type : assume (slot0[AKB_CS_TYPE_LSB+:3] == AKB_BR_COND);
          asm_s0_status : assume (slot0[AKB_CS_STAT_LSB+:2] == AKB_ST_UNSEEN
                                  || slot0[AKB_CS_STAT_LSB+:2] == (slot0[AKB_CS_TAKEN_BIT] ? AKB_ST_BIASED_NT
                                                                                           : AKB_ST_BIASED_T));
          asm_s1_reach : assume (slot1[AKB_CS_REACH_BIT] == (slot1[AKB_CS_VALID_BIT] && !slot0[AKB_CS_TAKEN_BIT]));
          asm_s1_taken : assume (!slot1[AKB_CS_TAKEN_BIT] || slot1[AKB_CS_REACH_BIT]);
          asm_s1_none : assume (slot1[AKB_CS_VALID_BIT] || slot1 == '0);
          asm_s1_type : assume (!slot1[AKB_CS_VALID_BIT]
                                || (slot1[AKB_CS_TYPE_LSB+:3] != AKB_BR_NONE && slot1[AKB_CS_TYPE_LSB+:3] != 3'd7));
          asm_s1_after : assume (!slot1[AKB_CS_VALID_BIT]
                                 || slot1[AKB_CS_OFF_LSB+:4] > slot0[AKB_CS_OFF_LSB+:4]);
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  akb_fv_train_prop #(
      .FTQ_DEPTH   (FTQ_DEPTH),
      .CHECK_RETIRE(CHECK_RETIRE),
      .CHECK_JOBS  (CHECK_JOBS)
  ) u_prop (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctl_two_hart    (ctl_two_hart),
      .dec_valid_i     (dec_valid_i),
      .dec_hart_i      (dec_hart_i),
      .dec_ftq_idx_i   (dec_ftq_idx_i),
      .dec_offset_i    (dec_offset_i),
      .exe_valid_i     (exe_valid_i),
      .exe_hart_i      (exe_hart_i),
      .exe_ftq_idx_i   (exe_ftq_idx_i),
      .exe_offset_i    (exe_offset_i),
      .exe_type_i      (exe_type_i),
      .ret_valid_i     (ret_valid_i),
      .ret_hart_i      (ret_hart_i),
      .ret_ftq_idx_i   (ret_ftq_idx_i),
      .ret_outcome_i   (ret_outcome_i),
      .pipe_cmt_valid  (pipe_cmt_valid),
      .pipe_cmt_hart   (pipe_cmt_hart),
      .pipe_cmt_role   (pipe_cmt_role),
      .pipe_cmt_entry  (pipe_cmt_entry),
      .ftq_free        (ftq_free),
      .ftq_count       (u_ftq.ftq_count_q),
      .ftq_mode        (u_ftq.ftq_two_hart_q),
      .ftq_tail_idx    (ftq_tail_idx),
      .ftq_head_idx    (ftq_head_idx),
      .ftq_rd_valid_rd (ftq_rd_valid_rd),
      .ftq_rd_all_rd   (ftq_rd_all_rd),
      .ftq_rd_idx_rd   (ftq_rd_idx_rd),
      .ftq_rd_off_rd   (ftq_rd_off_rd),
      .ftq_rd_taken_rd (ftq_rd_taken_rd),
      .ftq_rd_type_rd  (ftq_rd_type_rd),
      .ftq_bdisc_rd    (ftq_bdisc_rd),
      .ftq_rt_valid    (ftq_rt_valid),
      .ftq_rt_hart     (ftq_rt_hart),
      .ftq_rt_idx      (ftq_rt_idx),
      .ftq_rt_role     (ftq_rt_role),
      .ftq_rt_entry    (ftq_rt_entry),
      .trn_commit_valid(u_train.trn_commit_valid),
      .trn_bfn_bst_we  (trn_bfn_bst_we),
      .trn_bfn_bst_wrow(trn_bfn_bst_wrow),
      .trn_drop        (trn_drop),
      .trn_empty       (trn_empty),
      .trn_pending     (u_train.u_buffer.trn_pend_cnt_q)
  );

endmodule
