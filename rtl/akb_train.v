// =============================================================================
// akb_train.v
// Commit-time training of the predictor tables
// =============================================================================

module akb_train #(
    // The FTQ depth and the hart mode serve the bound checker alone
    /* verilator lint_off UNUSEDPARAM */
    parameter integer FTQ_DEPTH = 48,
    /* verilator lint_on UNUSEDPARAM */
    parameter integer RS_DEPTH  = 36
) (
    input wire clk,
    input wire rst_n,

    input wire [ 1:0] ctl_level,
    input wire [31:0] ctl_key0,
    input wire [31:0] ctl_key1,
    input wire        ctl_sweep,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire        ctl_two_hart,
    /* verilator lint_on UNUSEDSIGNAL */

    // Retire lanes
    input wire [  1:0] ftq_rt_valid,
    input wire         ftq_rt_hart,
    // Retire order is checked by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ 11:0] ftq_rt_idx,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [  3:0] ftq_rt_role,
    input wire [  7:0] ftq_rt_outcome,
    input wire [683:0] ftq_rt_entry,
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

    // Neural tables
    input wire [            7:0] bfn_theta,
    input wire [            5:0] bfn_tc,
    input wire                   bfn_rd0_grant,
    input wire [           63:0] bfn_bst_rdata_tr,
    input wire                   bfn_rd1_grant,
    input wire [          335:0] bfn_w2d_rdata_tr,
    input wire [RS_DEPTH*56-1:0] bfn_w1d_rdata_tr,

    // Corrector tables
    input wire [ 7:0] sc_theta,
    input wire [ 5:0] sc_tc,
    input wire [47:0] sc_bias_rdata_tr,
    input wire [23:0] sc_short_rdata_tr,
    input wire [23:0] sc_long_rdata_tr,

    input wire btb_wr_ready,
    input wire ind_wr_ready,

    // Buffer state
    output wire trn_level_high,
    output wire trn_empty,
    output wire trn_drop,

    // Neural table reads and writes
    output wire                   trn_bfn_rd0_valid,
    output wire [            1:0] trn_bfn_bst_rvalid,
    output wire [           15:0] trn_bfn_bst_row,
    output wire                   trn_bfn_rd1_valid,
    output wire [            1:0] trn_bfn_w2d_rvalid,
    output wire [           15:0] trn_bfn_w2d_row,
    output wire [ RS_DEPTH*6-1:0] trn_bfn_w1d_word,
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

    // Corrector reads and writes
    output wire [ 1:0] trn_sc_rvalid,
    output wire [15:0] trn_sc_bias_row,
    output wire [15:0] trn_sc_short_row,
    output wire [15:0] trn_sc_long_row,
    output wire [ 1:0] trn_sc_we,
    output wire [15:0] trn_sc_wbias_row,
    output wire [15:0] trn_sc_wshort_row,
    output wire [15:0] trn_sc_wlong_row,
    output wire [47:0] trn_sc_bias_wdata,
    output wire [23:0] trn_sc_short_wdata,
    output wire [23:0] trn_sc_long_wdata,
    output wire        trn_sc_theta_we,
    output wire [ 7:0] trn_sc_theta,
    output wire [ 5:0] trn_sc_tc,

    // Loop table, A slot 0 to B slot 1
    output wire         trn_loop_valid,
    output wire         trn_loop_hart,
    output wire [  3:0] trn_loop_slot_valid,
    output wire [187:0] trn_loop_pc,
    output wire [  3:0] trn_loop_taken,
    output wire [  3:0] trn_loop_hit,
    output wire [ 23:0] trn_loop_id,
    output wire [255:0] trn_loop_hot,
    output wire [ 39:0] trn_loop_cnt,
    output wire [  3:0] trn_loop_alloc,
    // Loop fields of the oldest job of the next cycle
    output wire [182:0] trn_loop_next,

    // BTB and indirect tables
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

    output wire [25:0] trn_events
);

  /* verilator lint_off UNUSEDPARAM */
  `include "akb_defs.vh"
  `include "akb_train_job.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer JOB_W = AKB_TJ_W;
  localparam integer TP_W = AKB_TP_W;
  localparam integer TO_W = AKB_TO_W;

  // ===========================================================================
  // Job creation
  // ===========================================================================
  wire             trn_bld_valid_b2;
  wire [JOB_W-1:0] trn_bld_job_b2;
  wire             trn_bld_busy;

  akb_train_build #(
      .RS_DEPTH(RS_DEPTH)
  ) u_build (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctl_level        (ctl_level),
      .ctl_key0         (ctl_key0),
      .ctl_key1         (ctl_key1),
      .ctl_sweep        (ctl_sweep),
      .ftq_rt_valid     (ftq_rt_valid),
      .ftq_rt_hart      (ftq_rt_hart),
      .ftq_rt_role      (ftq_rt_role),
      .ftq_rt_outcome   (ftq_rt_outcome),
      .ftq_rt_entry     (ftq_rt_entry),
      .ftq_rt_next_pc   (ftq_rt_next_pc),
      .ftq_rt_disc_valid(ftq_rt_disc_valid),
      .ftq_rt_disc_off  (ftq_rt_disc_off),
      .ftq_rt_disc_type (ftq_rt_disc_type),
      .ftq_rt_disc_cmp  (ftq_rt_disc_cmp),
      .ftq_rt_disc_taken(ftq_rt_disc_taken),
      .ftq_bdisc_rd     (ftq_bdisc_rd),
      .hist_w1d_row_rt  (hist_w1d_row_rt),
      .hist_rs_valid_rt (hist_rs_valid_rt),
      .hist_rs_out_rt   (hist_rs_out_rt),
      .hist_ghist_rt    (hist_ghist_rt),
      .hist_path_rt     (hist_path_rt),
      .hist_loop_cnt_rt (hist_loop_cnt_rt),
      .hist_sc_short_rt (hist_sc_short_rt),
      .hist_sc_long_rt  (hist_sc_long_rt),
      .bfn_theta        (bfn_theta),
      .trn_bld_valid_b2 (trn_bld_valid_b2),
      .trn_bld_job_b2   (trn_bld_job_b2),
      .trn_bld_busy     (trn_bld_busy)
  );

  // ===========================================================================
  // Update buffer
  // ===========================================================================
  wire             trn_a_valid;
  wire [      1:0] trn_a_need;
  wire [JOB_W-1:0] trn_a_job;
  wire [ TO_W-1:0] trn_a_loop;
  wire             trn_b_valid;
  wire [JOB_W-1:0] trn_b_job;
  wire             trn_commit_valid;
  wire             trn_a_pop_new;
  wire             trn_b_pop_new;
  wire [      1:0] trn_a_got_keep;
  wire [      1:0] trn_a_got_new;
  wire             trn_a_pop;
  wire             trn_b_pop;
  wire             trn_post_valid;
  wire [ TP_W-1:0] trn_post_wr;
  wire [      1:0] trn_post_btb_pend;
  wire [      1:0] trn_post_ind_pend;
  wire [      1:0] trn_post_btb_done;
  wire [      1:0] trn_post_ind_done;
  wire             trn_post_leave;
  wire             trn_post_slow_next;

  // The level of the cycle's own state is formed for the bound checker alone
  /* verilator lint_off UNUSEDSIGNAL */
  wire             trn_a_wait;
  wire             trn_post_slow;
  /* verilator lint_on UNUSEDSIGNAL */

  akb_train_buffer #(
      .RS_DEPTH(RS_DEPTH)
  ) u_buffer (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_sweep         (ctl_sweep),
      .trn_bld_valid_b2  (trn_bld_valid_b2),
      .trn_bld_job_b2    (trn_bld_job_b2),
      .trn_bld_busy      (trn_bld_busy),
      .trn_a_valid       (trn_a_valid),
      .trn_a_need        (trn_a_need),
      .trn_a_job         (trn_a_job),
      .trn_a_loop        (trn_a_loop),
      .trn_a_loop_hot    (trn_loop_hot),
      .trn_a_loop_next   (trn_loop_next),
      .trn_b_valid       (trn_b_valid),
      .trn_b_job         (trn_b_job),
      .trn_commit        (trn_commit_valid),
      .trn_a_pop_new     (trn_a_pop_new),
      .trn_b_pop_new     (trn_b_pop_new),
      .trn_a_got_keep    (trn_a_got_keep),
      .trn_a_got_new     (trn_a_got_new),
      .trn_a_pop         (trn_a_pop),
      .trn_b_pop         (trn_b_pop),
      .trn_post_valid    (trn_post_valid),
      .trn_post_wr       (trn_post_wr),
      .trn_post_btb_pend (trn_post_btb_pend),
      .trn_post_ind_pend (trn_post_ind_pend),
      .trn_post_btb_done (trn_post_btb_done),
      .trn_post_ind_done (trn_post_ind_done),
      .trn_post_leave    (trn_post_leave),
      .trn_post_slow_next(trn_post_slow_next),
      .trn_drop          (trn_drop),
      .trn_level_high    (trn_level_high),
      .trn_empty         (trn_empty)
  );

  // ===========================================================================
  // Read-modify-write and commit
  // ===========================================================================
  akb_train_rmw #(
      .RS_DEPTH(RS_DEPTH)
  ) u_rmw (
      .clk                (clk),
      .rst_n              (rst_n),
      .trn_a_valid        (trn_a_valid),
      .trn_a_need         (trn_a_need),
      .trn_a_job          (trn_a_job),
      .trn_a_loop         (trn_a_loop),
      .trn_b_valid        (trn_b_valid),
      .trn_b_job          (trn_b_job),
      .trn_a_pop          (trn_a_pop),
      .trn_b_pop          (trn_b_pop),
      .trn_commit         (trn_commit_valid),
      .trn_a_wait         (trn_a_wait),
      .trn_a_pop_new      (trn_a_pop_new),
      .trn_b_pop_new      (trn_b_pop_new),
      .trn_a_got_keep     (trn_a_got_keep),
      .trn_a_got_new      (trn_a_got_new),
      .bfn_theta          (bfn_theta),
      .bfn_tc             (bfn_tc),
      .sc_theta           (sc_theta),
      .sc_tc              (sc_tc),
      .bfn_rd0_grant      (bfn_rd0_grant),
      .bfn_bst_rdata_tr   (bfn_bst_rdata_tr),
      .bfn_rd1_grant      (bfn_rd1_grant),
      .bfn_w2d_rdata_tr   (bfn_w2d_rdata_tr),
      .bfn_w1d_rdata_tr   (bfn_w1d_rdata_tr),
      .sc_bias_rdata_tr   (sc_bias_rdata_tr),
      .sc_short_rdata_tr  (sc_short_rdata_tr),
      .sc_long_rdata_tr   (sc_long_rdata_tr),
      .trn_bfn_rd0_valid  (trn_bfn_rd0_valid),
      .trn_bfn_bst_rvalid (trn_bfn_bst_rvalid),
      .trn_bfn_bst_row    (trn_bfn_bst_row),
      .trn_bfn_rd1_valid  (trn_bfn_rd1_valid),
      .trn_bfn_w2d_rvalid (trn_bfn_w2d_rvalid),
      .trn_bfn_w2d_row    (trn_bfn_w2d_row),
      .trn_bfn_w1d_word   (trn_bfn_w1d_word),
      .trn_sc_rvalid      (trn_sc_rvalid),
      .trn_sc_bias_row    (trn_sc_bias_row),
      .trn_sc_short_row   (trn_sc_short_row),
      .trn_sc_long_row    (trn_sc_long_row),
      .trn_bfn_bst_we     (trn_bfn_bst_we),
      .trn_bfn_bst_wrow   (trn_bfn_bst_wrow),
      .trn_bfn_bst_wdata  (trn_bfn_bst_wdata),
      .trn_bfn_bst_wmask  (trn_bfn_bst_wmask),
      .trn_bfn_w2d_we     (trn_bfn_w2d_we),
      .trn_bfn_w2d_wrow   (trn_bfn_w2d_wrow),
      .trn_bfn_w2d_wdata  (trn_bfn_w2d_wdata),
      .trn_bfn_w1d_we     (trn_bfn_w1d_we),
      .trn_bfn_w1d_wword  (trn_bfn_w1d_wword),
      .trn_bfn_w1d_wdata  (trn_bfn_w1d_wdata),
      .trn_bfn_w1d_wmask  (trn_bfn_w1d_wmask),
      .trn_bfn_theta_we   (trn_bfn_theta_we),
      .trn_bfn_theta      (trn_bfn_theta),
      .trn_bfn_tc         (trn_bfn_tc),
      .trn_sc_we          (trn_sc_we),
      .trn_sc_wbias_row   (trn_sc_wbias_row),
      .trn_sc_wshort_row  (trn_sc_wshort_row),
      .trn_sc_wlong_row   (trn_sc_wlong_row),
      .trn_sc_bias_wdata  (trn_sc_bias_wdata),
      .trn_sc_short_wdata (trn_sc_short_wdata),
      .trn_sc_long_wdata  (trn_sc_long_wdata),
      .trn_sc_theta_we    (trn_sc_theta_we),
      .trn_sc_theta       (trn_sc_theta),
      .trn_sc_tc          (trn_sc_tc),
      .trn_loop_valid     (trn_loop_valid),
      .trn_loop_hart      (trn_loop_hart),
      .trn_loop_slot_valid(trn_loop_slot_valid),
      .trn_loop_pc        (trn_loop_pc),
      .trn_loop_taken     (trn_loop_taken),
      .trn_loop_hit       (trn_loop_hit),
      .trn_loop_id        (trn_loop_id),
      .trn_loop_cnt       (trn_loop_cnt),
      .trn_loop_alloc     (trn_loop_alloc)
  );

  // ===========================================================================
  // BTB and indirect writes
  // ===========================================================================
  akb_train_post #(
      .RS_DEPTH(RS_DEPTH)
  ) u_post (
      .clk               (clk),
      .rst_n             (rst_n),
      .trn_post_valid    (trn_post_valid),
      .trn_post_wr       (trn_post_wr),
      .trn_post_btb_pend (trn_post_btb_pend),
      .trn_post_ind_pend (trn_post_ind_pend),
      .btb_wr_ready      (btb_wr_ready),
      .ind_wr_ready      (ind_wr_ready),
      .trn_btb_valid     (trn_btb_valid),
      .trn_btb_set       (trn_btb_set),
      .trn_btb_way       (trn_btb_way),
      .trn_btb_alloc     (trn_btb_alloc),
      .trn_btb_valid_ways(trn_btb_valid_ways),
      .trn_btb_entry     (trn_btb_entry),
      .trn_btb_pc        (trn_btb_pc),
      .trn_btb_s1_new    (trn_btb_s1_new),
      .trn_btb_s1_target (trn_btb_s1_target),
      .trn_btb_s1_near   (trn_btb_s1_near),
      .trn_btb_s1_disp   (trn_btb_s1_disp),
      .trn_ind_valid     (trn_ind_valid),
      .trn_ind_idx       (trn_ind_idx),
      .trn_ind_entry     (trn_ind_entry),
      .trn_post_btb_done (trn_post_btb_done),
      .trn_post_ind_done (trn_post_ind_done),
      .trn_post_leave    (trn_post_leave),
      .trn_post_slow     (trn_post_slow),
      .trn_post_slow_next(trn_post_slow_next)
  );

  // ===========================================================================
  // Events
  // ===========================================================================
  // A slot that the corrector turned was right when its outcome is the
  // corrector's direction, the recorded sign bit
  reg     [AKB_LANES*AKB_SLOTS-1:0] trn_sc_right_rt;
  reg     [AKB_LANES*AKB_SLOTS-1:0] trn_sc_wrong_rt;
  reg     [           AKB_CS_W-1:0] trn_cs_rt;
  reg     [                    1:0] trn_out_rt;
  integer                           ev_lane;
  integer                           ev_slot;

  always @* begin
    for (ev_lane = 0; ev_lane < AKB_LANES; ev_lane = ev_lane + 1) begin
      for (ev_slot = 0; ev_slot < AKB_SLOTS; ev_slot = ev_slot + 1) begin
        trn_cs_rt = ftq_rt_entry[ev_lane*AKB_CE_W+AKB_CE_SLOT_LSB+ev_slot*AKB_CS_W+:AKB_CS_W];
        trn_out_rt = ftq_rt_outcome[(ev_lane*AKB_SLOTS+ev_slot)*2+:2];
        trn_sc_right_rt[ev_lane*AKB_SLOTS+ev_slot] = ftq_rt_valid[ev_lane]
            & trn_cs_rt[AKB_CS_VALID_BIT] & trn_cs_rt[AKB_CS_SCF_BIT]
            & (trn_out_rt == (trn_cs_rt[AKB_CS_SCS_BIT] ? AKB_OUT_TAKEN : AKB_OUT_NOT_TAKEN));
        trn_sc_wrong_rt[ev_lane*AKB_SLOTS+ev_slot] = ftq_rt_valid[ev_lane]
            & trn_cs_rt[AKB_CS_VALID_BIT] & trn_cs_rt[AKB_CS_SCF_BIT]
            & (trn_out_rt == (trn_cs_rt[AKB_CS_SCS_BIT] ? AKB_OUT_NOT_TAKEN : AKB_OUT_TAKEN));
      end
    end
  end

  reg [AKB_EV_W-1:0] trn_ev;

  always @* begin
    trn_ev                     = {AKB_EV_W{1'b0}};
    trn_ev[AKB_EV_JOB_CREATED] = trn_bld_valid_b2;
    trn_ev[AKB_EV_JOB_DROPPED] = trn_drop;
    trn_ev[AKB_EV_SC_RIGHT]    = |trn_sc_right_rt;
    trn_ev[AKB_EV_SC_WRONG]    = |trn_sc_wrong_rt;
  end

  assign trn_events = trn_ev;

endmodule
