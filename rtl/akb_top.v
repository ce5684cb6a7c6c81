// =============================================================================
// akb_top.v
// Arkabutla branch prediction unit top level
// =============================================================================

module akb_top #(
    parameter integer FTQ_DEPTH     = 48,
    parameter integer RS_DEPTH      = 36,
    parameter integer SNAP_INTERVAL = 8,
    parameter integer RAS_DEPTH     = 32
) (
    input wire clk,
    input wire rst_n,

    // Status
    output wire ready_o,

    // Fetch request, two lanes
    output wire [ 1:0] fetch_valid_o,
    output wire        fetch_hart_o,
    output wire [11:0] fetch_ftq_idx_o,
    output wire [ 3:0] fetch_role_o,
    output wire [95:0] fetch_pc_o,
    output wire [ 7:0] fetch_end_o,
    output wire [ 1:0] fetch_cross_o,
    output wire [ 3:0] fetch_slot_valid_o,
    output wire [15:0] fetch_slot_offset_o,
    output wire [ 3:0] fetch_slot_taken_o,
    output wire [95:0] fetch_next_pc_o,
    input  wire [ 1:0] fetch_stall_i,

    // Decode redirect
    input wire        dec_valid_i,
    input wire        dec_hart_i,
    input wire [ 5:0] dec_ftq_idx_i,
    input wire [ 3:0] dec_offset_i,
    input wire        dec_kind_i,
    input wire [47:0] dec_next_pc_i,
    input wire        dec_call_i,
    input wire        dec_compressed_i,

    // Execute redirect
    input wire        exe_valid_i,
    input wire        exe_hart_i,
    input wire [ 5:0] exe_ftq_idx_i,
    input wire [ 3:0] exe_offset_i,
    input wire        exe_taken_i,
    input wire [47:0] exe_next_pc_i,
    input wire [ 2:0] exe_type_i,
    input wire        exe_compressed_i,

    // Retire, two lanes
    input wire [ 1:0] ret_valid_i,
    input wire        ret_hart_i,
    input wire [11:0] ret_ftq_idx_i,
    input wire [ 7:0] ret_outcome_i,

    // APB4 configuration port
    input  wire        psel_i,
    input  wire        penable_i,
    input  wire        pwrite_i,
    input  wire [11:0] paddr_i,
    input  wire [31:0] pwdata_i,
    input  wire [ 3:0] pstrb_i,
    input  wire [ 2:0] pprot_i,
    output wire [31:0] prdata_o,
    output wire        pready_o,
    output wire        pslverr_o,

    // PMU events
    output wire [25:0] pmu_event_o
);

  `include "akb_defs.vh"

  localparam integer FTQ_IDX_W = 6;
  localparam integer RS_W = RS_DEPTH * AKB_W1D_ROW_W;
  localparam integer CE_W = AKB_CE_W;
  localparam integer PC_W = AKB_PC_W;
  localparam integer EV_W = AKB_EV_W;

  // ---------------------------------------------------------------------------
  // Reset and clocks
  // ---------------------------------------------------------------------------
  wire                   rst_sync_n;
  wire                   clk_neural;
  wire                   clk_loop;

  // ---------------------------------------------------------------------------
  // akb_ctl
  // ---------------------------------------------------------------------------
  wire                   ctl_ready;
  wire [            1:0] ctl_level;
  wire                   ctl_two_hart;
  wire                   ctl_sc_en;
  wire [           31:0] ctl_key0;
  wire [           31:0] ctl_key1;
  wire                   ctl_sweep;
  wire [            7:0] ctl_sweep_row;
  wire                   ctl_drain;
  wire                   ctl_hart_hold;
  wire                   ctl_clk_en_neural;
  wire                   ctl_clk_en_loop;

  // ---------------------------------------------------------------------------
  // akb_pipe
  // ---------------------------------------------------------------------------
  wire [            1:0] pipe_valid_p0;
  wire                   pipe_hart_p0;
  wire [     2*PC_W-1:0] pipe_pc_p0;
  wire [     4*PC_W-1:0] pipe_hart_pc_p0;
  wire                   pipe_blank_p0;
  wire [            1:0] pipe_valid_p1;
  wire                   pipe_hart_p1;
  wire [     2*PC_W-1:0] pipe_pc_p1;
  wire                   pipe_blank_p1;
  wire [       PC_W-1:0] pipe_expect_p1;
  wire [            1:0] pipe_valid_p2;
  wire                   pipe_hart_p2;
  wire [     2*PC_W-1:0] pipe_pc_p2;
  // Probe for the testbench, no unit reads it
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   pipe_blank_p2;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [            1:0] pipe_valid_p3;
  wire                   pipe_hart_p3;
  wire [     2*PC_W-1:0] pipe_pc_p3;
  // Probe for the testbench, no unit reads it
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   pipe_blank_p3;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [            3:0] pipe_slot_valid_p1;
  wire [           15:0] pipe_slot_off_p1;
  wire [           11:0] pipe_slot_type_p1;
  wire [            3:0] pipe_slot_cmp_p1;
  wire [            3:0] pipe_reach_p1;
  wire [            3:0] pipe_taken_p1;
  // Probe for the testbench, no unit reads it
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   pipe_p1_override;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   pipe_p1_disc_b;
  wire [            3:0] pipe_btb_dir_p3;
  wire                   pipe_p3_override;
  wire [     2*CE_W-1:0] pipe_blk_p3;
  wire [            1:0] pipe_park_valid;
  wire [            1:0] pipe_park_load;
  wire [            1:0] pipe_cmt_valid;
  wire                   pipe_cmt_hart;
  wire [2*FTQ_IDX_W-1:0] pipe_cmt_idx;
  wire [            3:0] pipe_cmt_role;
  wire [     2*CE_W-1:0] pipe_cmt_entry;
  wire [     4*PC_W-1:0] pipe_cmt_target;
  wire                   pipe_nonblank_busy;
  wire [       EV_W-1:0] pipe_events;

  // ---------------------------------------------------------------------------
  // akb_l0
  // ---------------------------------------------------------------------------
  wire [            1:0] l0_hit_p0;
  wire [     2*PC_W-1:0] l0_next_pc_p0;
  wire [            1:0] l0_an_valid_p0;
  wire [     2*PC_W-1:0] l0_an_pc_p0;
  wire                   l0_a_leave_p0;
  wire [            1:0] l0_hit_p1;
  wire [            1:0] l0_s0_valid_p1;
  wire [            7:0] l0_s0_off_p1;
  wire [            1:0] l0_s0_taken_p1;
  wire [            1:0] l0_s1_valid_p1;
  wire [            7:0] l0_s1_off_p1;
  wire [            1:0] l0_s1_taken_p1;
  wire [     2*PC_W-1:0] l0_s1_target_p1;
  wire [            1:0] l0_hit_p3;
  wire [            9:0] l0_idx_p3;

  // ---------------------------------------------------------------------------
  // akb_btb
  // ---------------------------------------------------------------------------
  wire [            1:0] btb_hit_p1;
  wire [            3:0] btb_way_p1;
  wire [            7:0] btb_valid_ways_p1;
  wire [          127:0] btb_entry_p1;
  wire [            1:0] btb_end_p1;
  wire [            1:0] btb_s0_valid_p1;
  wire [            7:0] btb_s0_off_p1;
  wire [            3:0] btb_s0_ctr_p1;
  wire [            1:0] btb_s0_cmp_p1;
  wire [     2*PC_W-1:0] btb_s0_target_p1;
  wire [            5:0] btb_s1_type_p1;
  wire [            7:0] btb_s1_off_p1;
  wire [            3:0] btb_s1_ctr_p1;
  wire [            1:0] btb_s1_cmp_p1;
  wire [     2*PC_W-1:0] btb_s1_target_p1;
  wire [            1:0] btb_s0_eq_p1;
  wire [            1:0] btb_s1_eq_p1;
  wire                   btb_s0_eq_b_p1;
  wire                   btb_s1_eq_b_p1;
  wire                   btb_wr_ready;

  // ---------------------------------------------------------------------------
  // akb_bfn
  // ---------------------------------------------------------------------------
  wire [            7:0] bfn_status_p1;
  wire [            3:0] bfn_dir_p3;
  wire [            7:0] bfn_src_p3;
  wire [            7:0] bfn_status_p3;
  wire [4*AKB_SUM_W-1:0] bfn_sum_p3;
  wire [            7:0] bfn_theta;
  wire [            5:0] bfn_tc;
  wire                   bfn_rd0_grant;
  wire [           63:0] bfn_bst_rdata_tr;
  wire [      2*168-1:0] bfn_w2d_rdata_tr;
  wire                   bfn_rd1_grant;
  wire [RS_DEPTH*56-1:0] bfn_w1d_rdata_tr;
  wire                   bfn_wread_p1;
  wire [            3:0] bfn_scs_p3;
  wire [            3:0] bfn_scc_p3;
  wire [            3:0] bfn_scf_p3;

  // ---------------------------------------------------------------------------
  // akb_sc
  // ---------------------------------------------------------------------------
  wire [            7:0] sc_sign_p3;
  wire [            7:0] sc_conf_p3;
  wire [           47:0] sc_bias_rdata_tr;
  wire [           23:0] sc_short_rdata_tr;
  wire [           23:0] sc_long_rdata_tr;
  wire [            7:0] sc_theta;
  wire [            5:0] sc_tc;

  // ---------------------------------------------------------------------------
  // akb_loop
  // ---------------------------------------------------------------------------
  wire [           23:0] loop_id_p2;
  wire [            3:0] loop_hit_p3;
  wire [           23:0] loop_id_p3;
  wire [            3:0] loop_dir_p3;
  wire [            3:0] loop_use_p3;
  wire [            3:0] loop_pred_p3;

  // ---------------------------------------------------------------------------
  // akb_ind
  // ---------------------------------------------------------------------------
  wire [            1:0] ind_hit_p3;
  wire [           67:0] ind_entry_p3;
  wire [     2*PC_W-1:0] ind_target_p3;
  wire                   ind_wr_ready;

  // ---------------------------------------------------------------------------
  // akb_ras
  // ---------------------------------------------------------------------------
  wire [       PC_W-1:0] ras_top_p1;
  wire [       PC_W-1:0] ras_next_p1;
  wire [            9:0] ras_ckpt_ptr_p3;
  wire [     2*PC_W-1:0] ras_ckpt_top_p3;

  // ---------------------------------------------------------------------------
  // akb_hist
  // ---------------------------------------------------------------------------
  wire [       RS_W-1:0] hist_w1d_row_p1;
  wire [   RS_DEPTH-1:0] hist_rs_valid_p1;
  wire [   RS_DEPTH-1:0] hist_rs_out_p1;
  wire [           10:0] hist_ghist_p1;
  wire [           31:0] hist_path_p1;
  wire [           39:0] hist_loop_cnt_p2;
  wire [            1:0] hist_repairing;
  wire [       RS_W-1:0] hist_w1d_row_rt;
  wire [   RS_DEPTH-1:0] hist_rs_valid_rt;
  wire [   RS_DEPTH-1:0] hist_rs_out_rt;
  wire [           10:0] hist_ghist_rt;
  wire [           31:0] hist_path_rt;
  wire [           39:0] hist_loop_cnt_rt;
  wire [           15:0] hist_sc_short_p1;
  wire [           15:0] hist_sc_long_p1;
  wire [           15:0] hist_sc_short_rt;
  wire [           15:0] hist_sc_long_rt;
  wire [       EV_W-1:0] hist_events;

  // ---------------------------------------------------------------------------
  // akb_ftq
  // ---------------------------------------------------------------------------
  wire [           11:0] ftq_free;
  wire [           35:0] ftq_free_cmt_n;
  wire [           11:0] ftq_tail_idx;
  wire [           11:0] ftq_head_idx;
  wire                   ftq_nonblank;
  wire                   ftq_empty;
  wire [            1:0] ftq_rd_valid_rd;
  wire [            1:0] ftq_rd_exe_rd;
  wire [            1:0] ftq_rd_all_rd;
  wire [           11:0] ftq_rd_idx_rd;
  wire [            7:0] ftq_rd_off_rd;
  wire [            1:0] ftq_rd_taken_rd;
  wire [            5:0] ftq_rd_type_rd;
  wire [     2*PC_W-1:0] ftq_rd_next_pc_rd;
  wire [            1:0] ftq_rd_ckpt_valid_rd;
  wire [            9:0] ftq_rd_ras_ptr_rd;
  wire [     2*PC_W-1:0] ftq_rd_ras_top_rd;
  wire [            3:0] ftq_rd_ras_op_rd;
  wire [     2*PC_W-1:0] ftq_rd_ras_push_rd;
  wire [            1:0] ftq_bdisc_rd;
  wire [            1:0] ftq_rt_valid;
  wire                   ftq_rt_hart;
  wire [2*FTQ_IDX_W-1:0] ftq_rt_idx;
  wire [            3:0] ftq_rt_role;
  wire [            7:0] ftq_rt_outcome;
  wire [     2*CE_W-1:0] ftq_rt_entry;
  wire [     2*PC_W-1:0] ftq_rt_next_pc;
  wire [            1:0] ftq_rt_disc_valid;
  wire [            7:0] ftq_rt_disc_off;
  wire [            5:0] ftq_rt_disc_type;
  wire [            1:0] ftq_rt_disc_cmp;
  wire [            1:0] ftq_rt_disc_taken;
  wire [       EV_W-1:0] ftq_events;

  // ---------------------------------------------------------------------------
  // akb_train
  // ---------------------------------------------------------------------------
  wire                   trn_level_high;
  wire                   trn_empty;
  wire                   trn_drop;
  wire                   trn_bfn_rd0_valid;
  wire [            1:0] trn_bfn_bst_rvalid;
  wire [           15:0] trn_bfn_bst_row;
  wire                   trn_bfn_rd1_valid;
  wire [            1:0] trn_bfn_w2d_rvalid;
  wire [           15:0] trn_bfn_w2d_row;
  wire [ RS_DEPTH*6-1:0] trn_bfn_w1d_word;
  wire [            1:0] trn_bfn_bst_we;
  wire [           15:0] trn_bfn_bst_wrow;
  wire [           63:0] trn_bfn_bst_wdata;
  wire [           63:0] trn_bfn_bst_wmask;
  wire [            1:0] trn_bfn_w2d_we;
  wire [           15:0] trn_bfn_w2d_wrow;
  wire [      2*168-1:0] trn_bfn_w2d_wdata;
  wire [   RS_DEPTH-1:0] trn_bfn_w1d_we;
  wire [ RS_DEPTH*6-1:0] trn_bfn_w1d_wword;
  wire [RS_DEPTH*56-1:0] trn_bfn_w1d_wdata;
  wire [ RS_DEPTH*4-1:0] trn_bfn_w1d_wmask;
  wire                   trn_bfn_theta_we;
  wire [            7:0] trn_bfn_theta;
  wire [            5:0] trn_bfn_tc;
  wire                   trn_loop_valid;
  wire                   trn_loop_hart;
  wire [            3:0] trn_loop_slot_valid;
  wire [     4*PC_W-1:0] trn_loop_pc;
  wire [            3:0] trn_loop_taken;
  wire [            3:0] trn_loop_hit;
  wire [           23:0] trn_loop_id;
  wire [          255:0] trn_loop_hot;
  wire [           39:0] trn_loop_cnt;
  wire [            3:0] trn_loop_alloc;
  wire [          182:0] trn_loop_next;
  wire                   trn_btb_valid;
  wire [            8:0] trn_btb_set;
  wire [            1:0] trn_btb_way;
  wire                   trn_btb_alloc;
  wire [            3:0] trn_btb_valid_ways;
  wire [           63:0] trn_btb_entry;
  wire [       PC_W-1:0] trn_btb_pc;
  wire                   trn_btb_s1_new;
  wire [       PC_W-1:0] trn_btb_s1_target;
  wire                   trn_btb_s1_near;
  wire [           19:0] trn_btb_s1_disp;
  wire                   trn_ind_valid;
  wire [            8:0] trn_ind_idx;
  wire [           33:0] trn_ind_entry;
  wire [       EV_W-1:0] trn_events;
  wire [            1:0] trn_sc_rvalid;
  wire [           15:0] trn_sc_bias_row;
  wire [           15:0] trn_sc_short_row;
  wire [           15:0] trn_sc_long_row;
  wire [            1:0] trn_sc_we;
  wire [           15:0] trn_sc_wbias_row;
  wire [           15:0] trn_sc_wshort_row;
  wire [           15:0] trn_sc_wlong_row;
  wire [           47:0] trn_sc_bias_wdata;
  wire [           23:0] trn_sc_short_wdata;
  wire [           23:0] trn_sc_long_wdata;
  wire                   trn_sc_theta_we;
  wire [            7:0] trn_sc_theta;
  wire [            5:0] trn_sc_tc;

  // ===========================================================================
  // Reset synchronizer and clock gates
  // ===========================================================================
  akb_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_async_n(rst_n),
      .rst_sync_n (rst_sync_n)
  );

  akb_clkgate u_cg_neural (
      .clk_i    (clk),
      .en_i     (ctl_clk_en_neural),
      .test_en_i(1'b0),
      .clk_o    (clk_neural)
  );

  akb_clkgate u_cg_loop (
      .clk_i    (clk),
      .en_i     (ctl_clk_en_loop),
      .test_en_i(1'b0),
      .clk_o    (clk_loop)
  );

  // ===========================================================================
  // Control and registers
  // ===========================================================================
  akb_ctl u_ctl (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .psel_i            (psel_i),
      .penable_i         (penable_i),
      .pwrite_i          (pwrite_i),
      .paddr_i           (paddr_i),
      .pwdata_i          (pwdata_i),
      .pstrb_i           (pstrb_i),
      .pprot_i           (pprot_i),
      .prdata_o          (prdata_o),
      .pready_o          (pready_o),
      .pslverr_o         (pslverr_o),
      .ftq_nonblank      (ftq_nonblank),
      .ftq_empty         (ftq_empty),
      .pipe_nonblank_busy(pipe_nonblank_busy),
      .trn_empty         (trn_empty),
      .trn_drop          (trn_drop),
      .bfn_theta         (bfn_theta),
      .sc_theta          (sc_theta),
      .unit_events       (pipe_events | hist_events | ftq_events | trn_events),
      .ctl_ready         (ctl_ready),
      .ctl_level         (ctl_level),
      .ctl_two_hart      (ctl_two_hart),
      .ctl_sc_en         (ctl_sc_en),
      .ctl_key0          (ctl_key0),
      .ctl_key1          (ctl_key1),
      .ctl_sweep         (ctl_sweep),
      .ctl_sweep_row     (ctl_sweep_row),
      .ctl_drain         (ctl_drain),
      .ctl_hart_hold     (ctl_hart_hold),
      .ctl_clk_en_neural (ctl_clk_en_neural),
      .ctl_clk_en_loop   (ctl_clk_en_loop),
      .ctl_pmu_event     (pmu_event_o)
  );

  assign ready_o = ctl_ready;

  // ===========================================================================
  // Pipeline control
  // ===========================================================================
  akb_pipe #(
      .FTQ_DEPTH(FTQ_DEPTH)
  ) u_pipe (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .ctl_level         (ctl_level),
      .ctl_two_hart      (ctl_two_hart),
      .ctl_sweep         (ctl_sweep),
      .ctl_drain         (ctl_drain),
      .ctl_hart_hold     (ctl_hart_hold),
      .ftq_free          (ftq_free),
      .ftq_free_cmt_n    (ftq_free_cmt_n),
      .ftq_tail_idx      (ftq_tail_idx),
      .ftq_rd_valid_rd   (ftq_rd_valid_rd),
      .ftq_rd_exe_rd     (ftq_rd_exe_rd),
      .ftq_rd_next_pc_rd (ftq_rd_next_pc_rd),
      .hist_repairing    (hist_repairing),
      .trn_level_high    (trn_level_high),
      .l0_hit_p0         (l0_hit_p0),
      .l0_next_pc_p0     (l0_next_pc_p0),
      .l0_an_valid_p0    (l0_an_valid_p0),
      .l0_an_pc_p0       (l0_an_pc_p0),
      .l0_a_leave_p0     (l0_a_leave_p0),
      .l0_hit_p1         (l0_hit_p1),
      .l0_s0_valid_p1    (l0_s0_valid_p1),
      .l0_s0_off_p1      (l0_s0_off_p1),
      .l0_s0_taken_p1    (l0_s0_taken_p1),
      .l0_s1_valid_p1    (l0_s1_valid_p1),
      .l0_s1_off_p1      (l0_s1_off_p1),
      .l0_s1_taken_p1    (l0_s1_taken_p1),
      .l0_s1_target_p1   (l0_s1_target_p1),
      .l0_hit_p3         (l0_hit_p3),
      .l0_idx_p3         (l0_idx_p3),
      .btb_hit_p1        (btb_hit_p1),
      .btb_way_p1        (btb_way_p1),
      .btb_valid_ways_p1 (btb_valid_ways_p1),
      .btb_entry_p1      (btb_entry_p1),
      .btb_end_p1        (btb_end_p1),
      .btb_s0_valid_p1   (btb_s0_valid_p1),
      .btb_s0_off_p1     (btb_s0_off_p1),
      .btb_s0_ctr_p1     (btb_s0_ctr_p1),
      .btb_s0_cmp_p1     (btb_s0_cmp_p1),
      .btb_s0_target_p1  (btb_s0_target_p1),
      .btb_s1_type_p1    (btb_s1_type_p1),
      .btb_s1_off_p1     (btb_s1_off_p1),
      .btb_s1_ctr_p1     (btb_s1_ctr_p1),
      .btb_s1_cmp_p1     (btb_s1_cmp_p1),
      .btb_s1_target_p1  (btb_s1_target_p1),
      .btb_s0_eq_p1      (btb_s0_eq_p1),
      .btb_s1_eq_p1      (btb_s1_eq_p1),
      .btb_s0_eq_b_p1    (btb_s0_eq_b_p1),
      .btb_s1_eq_b_p1    (btb_s1_eq_b_p1),
      .ras_top_p1        (ras_top_p1),
      .ras_next_p1       (ras_next_p1),
      .ras_ckpt_ptr_p3   (ras_ckpt_ptr_p3),
      .ras_ckpt_top_p3   (ras_ckpt_top_p3),
      .bfn_dir_p3        (bfn_dir_p3),
      .bfn_src_p3        (bfn_src_p3),
      .bfn_status_p3     (bfn_status_p3),
      .bfn_sum_p3        (bfn_sum_p3),
      .bfn_scs_p3        (bfn_scs_p3),
      .bfn_scc_p3        (bfn_scc_p3),
      .bfn_scf_p3        (bfn_scf_p3),
      .loop_hit_p3       (loop_hit_p3),
      .loop_id_p3        (loop_id_p3),
      .loop_dir_p3       (loop_dir_p3),
      .ind_hit_p3        (ind_hit_p3),
      .ind_entry_p3      (ind_entry_p3),
      .ind_target_p3     (ind_target_p3),
      .pipe_valid_p0     (pipe_valid_p0),
      .pipe_hart_p0      (pipe_hart_p0),
      .pipe_pc_p0        (pipe_pc_p0),
      .pipe_hart_pc_p0   (pipe_hart_pc_p0),
      .pipe_blank_p0     (pipe_blank_p0),
      .pipe_valid_p1     (pipe_valid_p1),
      .pipe_hart_p1      (pipe_hart_p1),
      .pipe_pc_p1        (pipe_pc_p1),
      .pipe_blank_p1     (pipe_blank_p1),
      .pipe_expect_p1    (pipe_expect_p1),
      .pipe_valid_p2     (pipe_valid_p2),
      .pipe_hart_p2      (pipe_hart_p2),
      .pipe_pc_p2        (pipe_pc_p2),
      .pipe_blank_p2     (pipe_blank_p2),
      .pipe_valid_p3     (pipe_valid_p3),
      .pipe_hart_p3      (pipe_hart_p3),
      .pipe_pc_p3        (pipe_pc_p3),
      .pipe_blank_p3     (pipe_blank_p3),
      .pipe_slot_valid_p1(pipe_slot_valid_p1),
      .pipe_slot_off_p1  (pipe_slot_off_p1),
      .pipe_slot_type_p1 (pipe_slot_type_p1),
      .pipe_slot_cmp_p1  (pipe_slot_cmp_p1),
      .pipe_reach_p1     (pipe_reach_p1),
      .pipe_taken_p1     (pipe_taken_p1),
      .pipe_p1_override  (pipe_p1_override),
      .pipe_p1_disc_b    (pipe_p1_disc_b),
      .pipe_btb_dir_p3   (pipe_btb_dir_p3),
      .pipe_p3_override  (pipe_p3_override),
      .pipe_blk_p3       (pipe_blk_p3),
      .pipe_park_valid   (pipe_park_valid),
      .pipe_park_load    (pipe_park_load),
      .pipe_cmt_valid    (pipe_cmt_valid),
      .pipe_cmt_hart     (pipe_cmt_hart),
      .pipe_cmt_idx      (pipe_cmt_idx),
      .pipe_cmt_role     (pipe_cmt_role),
      .pipe_cmt_entry    (pipe_cmt_entry),
      .pipe_cmt_target   (pipe_cmt_target),
      .pipe_nonblank_busy(pipe_nonblank_busy),
      .pipe_events       (pipe_events)
  );

  // ===========================================================================
  // Next-block and target predictors
  // ===========================================================================
  akb_l0 u_l0 (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .ctl_key0       (ctl_key0),
      .ctl_key1       (ctl_key1),
      .ctl_sweep      (ctl_sweep),
      .pipe_valid_p0  (pipe_valid_p0),
      .pipe_hart_p0   (pipe_hart_p0),
      .pipe_hart_pc_p0(pipe_hart_pc_p0),
      .pipe_blank_p0  (pipe_blank_p0),
      .pipe_cmt_valid (pipe_cmt_valid),
      .pipe_cmt_hart  (pipe_cmt_hart),
      .pipe_cmt_entry (pipe_cmt_entry),
      .pipe_cmt_target(pipe_cmt_target),
      .ftq_rd_valid_rd(ftq_rd_valid_rd),
      .l0_hit_p0      (l0_hit_p0),
      .l0_next_pc_p0  (l0_next_pc_p0),
      .l0_an_valid_p0 (l0_an_valid_p0),
      .l0_an_pc_p0    (l0_an_pc_p0),
      .l0_a_leave_p0  (l0_a_leave_p0),
      .l0_hit_p1      (l0_hit_p1),
      .l0_s0_valid_p1 (l0_s0_valid_p1),
      .l0_s0_off_p1   (l0_s0_off_p1),
      .l0_s0_taken_p1 (l0_s0_taken_p1),
      .l0_s1_valid_p1 (l0_s1_valid_p1),
      .l0_s1_off_p1   (l0_s1_off_p1),
      .l0_s1_taken_p1 (l0_s1_taken_p1),
      .l0_s1_target_p1(l0_s1_target_p1),
      .l0_hit_p3      (l0_hit_p3),
      .l0_idx_p3      (l0_idx_p3)
  );

  akb_btb u_btb (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .ctl_key0          (ctl_key0),
      .ctl_key1          (ctl_key1),
      .ctl_sweep         (ctl_sweep),
      .ctl_sweep_row     (ctl_sweep_row),
      .pipe_valid_p0     (pipe_valid_p0),
      .pipe_hart_p0      (pipe_hart_p0),
      .pipe_pc_p0        (pipe_pc_p0),
      .pipe_blank_p0     (pipe_blank_p0),
      .pipe_pc_p1        (pipe_pc_p1),
      .pipe_expect_p1    (pipe_expect_p1),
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
      .btb_hit_p1        (btb_hit_p1),
      .btb_way_p1        (btb_way_p1),
      .btb_valid_ways_p1 (btb_valid_ways_p1),
      .btb_entry_p1      (btb_entry_p1),
      .btb_end_p1        (btb_end_p1),
      .btb_s0_valid_p1   (btb_s0_valid_p1),
      .btb_s0_off_p1     (btb_s0_off_p1),
      .btb_s0_ctr_p1     (btb_s0_ctr_p1),
      .btb_s0_cmp_p1     (btb_s0_cmp_p1),
      .btb_s0_target_p1  (btb_s0_target_p1),
      .btb_s1_type_p1    (btb_s1_type_p1),
      .btb_s1_off_p1     (btb_s1_off_p1),
      .btb_s1_ctr_p1     (btb_s1_ctr_p1),
      .btb_s1_cmp_p1     (btb_s1_cmp_p1),
      .btb_s1_target_p1  (btb_s1_target_p1),
      .btb_s0_eq_p1      (btb_s0_eq_p1),
      .btb_s1_eq_p1      (btb_s1_eq_p1),
      .btb_s0_eq_b_p1    (btb_s0_eq_b_p1),
      .btb_s1_eq_b_p1    (btb_s1_eq_b_p1),
      .btb_wr_ready      (btb_wr_ready)
  );

  akb_ind u_ind (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .ctl_key0          (ctl_key0),
      .ctl_key1          (ctl_key1),
      .ctl_sweep         (ctl_sweep),
      .ctl_sweep_row     (ctl_sweep_row),
      .pipe_valid_p1     (pipe_valid_p1),
      .pipe_hart_p1      (pipe_hart_p1),
      .pipe_pc_p1        (pipe_pc_p1),
      .pipe_blank_p1     (pipe_blank_p1),
      .pipe_slot_valid_p1(pipe_slot_valid_p1),
      .pipe_slot_type_p1 (pipe_slot_type_p1),
      .hist_path_p1      (hist_path_p1),
      .pipe_valid_p2     (pipe_valid_p2),
      .pipe_pc_p2        (pipe_pc_p2),
      .pipe_pc_p3        (pipe_pc_p3),
      .trn_ind_valid     (trn_ind_valid),
      .trn_ind_idx       (trn_ind_idx),
      .trn_ind_entry     (trn_ind_entry),
      .ind_hit_p3        (ind_hit_p3),
      .ind_entry_p3      (ind_entry_p3),
      .ind_target_p3     (ind_target_p3),
      .ind_wr_ready      (ind_wr_ready)
  );

  akb_ras #(
      .RAS_DEPTH(RAS_DEPTH)
  ) u_ras (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .pipe_valid_p1       (pipe_valid_p1),
      .pipe_hart_p1        (pipe_hart_p1),
      .pipe_pc_p1          (pipe_pc_p1),
      .pipe_blank_p1       (pipe_blank_p1),
      .pipe_slot_valid_p1  (pipe_slot_valid_p1),
      .pipe_slot_off_p1    (pipe_slot_off_p1),
      .pipe_slot_type_p1   (pipe_slot_type_p1),
      .pipe_slot_cmp_p1    (pipe_slot_cmp_p1),
      .pipe_reach_p1       (pipe_reach_p1),
      .pipe_taken_p1       (pipe_taken_p1),
      .pipe_p1_disc_b      (pipe_p1_disc_b),
      .pipe_valid_p2       (pipe_valid_p2),
      .pipe_hart_p2        (pipe_hart_p2),
      .pipe_valid_p3       (pipe_valid_p3),
      .pipe_hart_p3        (pipe_hart_p3),
      .pipe_p3_override    (pipe_p3_override),
      .pipe_blk_p3         (pipe_blk_p3),
      .pipe_cmt_valid      (pipe_cmt_valid),
      .ftq_rd_valid_rd     (ftq_rd_valid_rd),
      .ftq_rd_all_rd       (ftq_rd_all_rd),
      .ftq_rd_ckpt_valid_rd(ftq_rd_ckpt_valid_rd),
      .ftq_rd_ras_ptr_rd   (ftq_rd_ras_ptr_rd),
      .ftq_rd_ras_top_rd   (ftq_rd_ras_top_rd),
      .ftq_rd_ras_op_rd    (ftq_rd_ras_op_rd),
      .ftq_rd_ras_push_rd  (ftq_rd_ras_push_rd),
      .ras_top_p1          (ras_top_p1),
      .ras_next_p1         (ras_next_p1),
      .ras_ckpt_ptr_p3     (ras_ckpt_ptr_p3),
      .ras_ckpt_top_p3     (ras_ckpt_top_p3)
  );

  // ===========================================================================
  // Direction predictors
  // ===========================================================================
  akb_bfn #(
      .RS_DEPTH(RS_DEPTH)
  ) u_bfn (
      .clk               (clk),
      .clk_tables        (clk_neural),
      .rst_n             (rst_sync_n),
      .ctl_level         (ctl_level),
      .ctl_key0          (ctl_key0),
      .ctl_key1          (ctl_key1),
      .ctl_sweep         (ctl_sweep),
      .ctl_sweep_row     (ctl_sweep_row),
      .pipe_valid_p0     (pipe_valid_p0),
      .pipe_hart_p0      (pipe_hart_p0),
      .pipe_pc_p0        (pipe_pc_p0),
      .pipe_blank_p0     (pipe_blank_p0),
      .pipe_valid_p1     (pipe_valid_p1),
      .pipe_pc_p1        (pipe_pc_p1),
      .pipe_blank_p1     (pipe_blank_p1),
      .btb_s0_off_p1     (btb_s0_off_p1),
      .btb_s1_off_p1     (btb_s1_off_p1),
      .pipe_slot_valid_p1(pipe_slot_valid_p1),
      .pipe_slot_type_p1 (pipe_slot_type_p1),
      .pipe_reach_p1     (pipe_reach_p1),
      .pipe_taken_p1     (pipe_taken_p1),
      .hist_w1d_row_p1   (hist_w1d_row_p1),
      .hist_rs_valid_p1  (hist_rs_valid_p1),
      .hist_rs_out_p1    (hist_rs_out_p1),
      .hist_ghist_p1     (hist_ghist_p1),
      .pipe_btb_dir_p3   (pipe_btb_dir_p3),
      .loop_use_p3       (loop_use_p3),
      .loop_pred_p3      (loop_pred_p3),
      .sc_sign_p3        (sc_sign_p3),
      .sc_conf_p3        (sc_conf_p3),
      .ctl_sc_en         (ctl_sc_en),
      .trn_bfn_rd0_valid (trn_bfn_rd0_valid),
      .trn_bfn_bst_rvalid(trn_bfn_bst_rvalid),
      .trn_bfn_bst_row   (trn_bfn_bst_row),
      .trn_bfn_rd1_valid (trn_bfn_rd1_valid),
      .trn_bfn_w2d_rvalid(trn_bfn_w2d_rvalid),
      .trn_bfn_w2d_row   (trn_bfn_w2d_row),
      .trn_bfn_w1d_word  (trn_bfn_w1d_word),
      .trn_bfn_bst_we    (trn_bfn_bst_we),
      .trn_bfn_bst_wrow  (trn_bfn_bst_wrow),
      .trn_bfn_bst_wdata (trn_bfn_bst_wdata),
      .trn_bfn_bst_wmask (trn_bfn_bst_wmask),
      .trn_bfn_w2d_we    (trn_bfn_w2d_we),
      .trn_bfn_w2d_wrow  (trn_bfn_w2d_wrow),
      .trn_bfn_w2d_wdata (trn_bfn_w2d_wdata),
      .trn_bfn_w1d_we    (trn_bfn_w1d_we),
      .trn_bfn_w1d_wword (trn_bfn_w1d_wword),
      .trn_bfn_w1d_wdata (trn_bfn_w1d_wdata),
      .trn_bfn_w1d_wmask (trn_bfn_w1d_wmask),
      .trn_bfn_theta_we  (trn_bfn_theta_we),
      .trn_bfn_theta     (trn_bfn_theta),
      .trn_bfn_tc        (trn_bfn_tc),
      .bfn_status_p1     (bfn_status_p1),
      .bfn_dir_p3        (bfn_dir_p3),
      .bfn_src_p3        (bfn_src_p3),
      .bfn_status_p3     (bfn_status_p3),
      .bfn_sum_p3        (bfn_sum_p3),
      .bfn_scs_p3        (bfn_scs_p3),
      .bfn_scc_p3        (bfn_scc_p3),
      .bfn_scf_p3        (bfn_scf_p3),
      .bfn_theta         (bfn_theta),
      .bfn_tc            (bfn_tc),
      .bfn_rd0_grant     (bfn_rd0_grant),
      .bfn_bst_rdata_tr  (bfn_bst_rdata_tr),
      .bfn_rd1_grant     (bfn_rd1_grant),
      .bfn_w2d_rdata_tr  (bfn_w2d_rdata_tr),
      .bfn_w1d_rdata_tr  (bfn_w1d_rdata_tr),
      .bfn_wread_p1      (bfn_wread_p1)
  );

  akb_sc u_sc (
      .clk               (clk),
      .clk_tables        (clk_neural),
      .rst_n             (rst_sync_n),
      .ctl_level         (ctl_level),
      .ctl_key0          (ctl_key0),
      .ctl_key1          (ctl_key1),
      .ctl_sweep         (ctl_sweep),
      .ctl_sweep_row     (ctl_sweep_row),
      .pipe_valid_p1     (pipe_valid_p1),
      .pipe_hart_p1      (pipe_hart_p1),
      .pipe_pc_p1        (pipe_pc_p1),
      .pipe_blank_p1     (pipe_blank_p1),
      .bfn_wread_p1      (bfn_wread_p1),
      .bfn_rd1_grant     (bfn_rd1_grant),
      .hist_sc_short_p1  (hist_sc_short_p1),
      .hist_sc_long_p1   (hist_sc_long_p1),
      .trn_sc_rvalid     (trn_sc_rvalid),
      .trn_sc_bias_row   (trn_sc_bias_row),
      .trn_sc_short_row  (trn_sc_short_row),
      .trn_sc_long_row   (trn_sc_long_row),
      .trn_sc_we         (trn_sc_we),
      .trn_sc_wbias_row  (trn_sc_wbias_row),
      .trn_sc_wshort_row (trn_sc_wshort_row),
      .trn_sc_wlong_row  (trn_sc_wlong_row),
      .trn_sc_bias_wdata (trn_sc_bias_wdata),
      .trn_sc_short_wdata(trn_sc_short_wdata),
      .trn_sc_long_wdata (trn_sc_long_wdata),
      .trn_sc_theta_we   (trn_sc_theta_we),
      .trn_sc_theta      (trn_sc_theta),
      .trn_sc_tc         (trn_sc_tc),
      .sc_sign_p3        (sc_sign_p3),
      .sc_conf_p3        (sc_conf_p3),
      .sc_bias_rdata_tr  (sc_bias_rdata_tr),
      .sc_short_rdata_tr (sc_short_rdata_tr),
      .sc_long_rdata_tr  (sc_long_rdata_tr),
      .sc_theta          (sc_theta),
      .sc_tc             (sc_tc)
  );

  akb_loop u_loop (
      .clk                (clk),
      .clk_tables         (clk_loop),
      .rst_n              (rst_sync_n),
      .ctl_level          (ctl_level),
      .ctl_key0           (ctl_key0),
      .ctl_key1           (ctl_key1),
      .ctl_sweep          (ctl_sweep),
      .pipe_valid_p1      (pipe_valid_p1),
      .pipe_hart_p1       (pipe_hart_p1),
      .pipe_pc_p1         (pipe_pc_p1),
      .pipe_blank_p1      (pipe_blank_p1),
      .btb_s0_valid_p1    (btb_s0_valid_p1),
      .btb_s0_off_p1      (btb_s0_off_p1),
      .btb_s1_type_p1     (btb_s1_type_p1),
      .btb_s1_off_p1      (btb_s1_off_p1),
      .hist_loop_cnt_p2   (hist_loop_cnt_p2),
      .pipe_cmt_valid     (pipe_cmt_valid),
      .pipe_cmt_hart      (pipe_cmt_hart),
      .pipe_cmt_entry     (pipe_cmt_entry),
      .trn_loop_valid     (trn_loop_valid),
      .trn_loop_hart      (trn_loop_hart),
      .trn_loop_slot_valid(trn_loop_slot_valid),
      .trn_loop_pc        (trn_loop_pc),
      .trn_loop_taken     (trn_loop_taken),
      .trn_loop_hit       (trn_loop_hit),
      .trn_loop_id        (trn_loop_id),
      .trn_loop_hot       (trn_loop_hot),
      .trn_loop_cnt       (trn_loop_cnt),
      .trn_loop_alloc     (trn_loop_alloc),
      .loop_id_p2         (loop_id_p2),
      .trn_loop_next      (trn_loop_next),
      .loop_hit_p3        (loop_hit_p3),
      .loop_id_p3         (loop_id_p3),
      .loop_dir_p3        (loop_dir_p3),
      .loop_use_p3        (loop_use_p3),
      .loop_pred_p3       (loop_pred_p3)
  );

  // ===========================================================================
  // Histories
  // ===========================================================================
  akb_hist #(
      .FTQ_DEPTH    (FTQ_DEPTH),
      .RS_DEPTH     (RS_DEPTH),
      .SNAP_INTERVAL(SNAP_INTERVAL)
  ) u_hist (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .ctl_key0          (ctl_key0),
      .ctl_key1          (ctl_key1),
      .pipe_valid_p1     (pipe_valid_p1),
      .pipe_hart_p1      (pipe_hart_p1),
      .pipe_pc_p1        (pipe_pc_p1),
      .pipe_blank_p1     (pipe_blank_p1),
      .pipe_slot_valid_p1(pipe_slot_valid_p1),
      .pipe_slot_off_p1  (pipe_slot_off_p1),
      .pipe_slot_type_p1 (pipe_slot_type_p1),
      .pipe_reach_p1     (pipe_reach_p1),
      .pipe_taken_p1     (pipe_taken_p1),
      .pipe_p1_disc_b    (pipe_p1_disc_b),
      .bfn_status_p1     (bfn_status_p1),
      .loop_id_p2        (loop_id_p2),
      .pipe_hart_p3      (pipe_hart_p3),
      .pipe_p3_override  (pipe_p3_override),
      .pipe_blk_p3       (pipe_blk_p3),
      .pipe_park_valid   (pipe_park_valid),
      .pipe_park_load    (pipe_park_load),
      .pipe_cmt_valid    (pipe_cmt_valid),
      .pipe_cmt_hart     (pipe_cmt_hart),
      .pipe_cmt_idx      (pipe_cmt_idx),
      .pipe_cmt_entry    (pipe_cmt_entry),
      .ftq_head_idx      (ftq_head_idx),
      .ftq_rd_valid_rd   (ftq_rd_valid_rd),
      .ftq_rd_all_rd     (ftq_rd_all_rd),
      .ftq_rd_idx_rd     (ftq_rd_idx_rd),
      .ftq_rd_off_rd     (ftq_rd_off_rd),
      .ftq_rd_taken_rd   (ftq_rd_taken_rd),
      .ftq_rd_type_rd    (ftq_rd_type_rd),
      .ftq_rt_valid      (ftq_rt_valid),
      .ftq_rt_hart       (ftq_rt_hart),
      .ftq_rt_idx        (ftq_rt_idx),
      .ftq_rt_outcome    (ftq_rt_outcome),
      .ftq_rt_entry      (ftq_rt_entry),
      .hist_w1d_row_p1   (hist_w1d_row_p1),
      .hist_rs_valid_p1  (hist_rs_valid_p1),
      .hist_rs_out_p1    (hist_rs_out_p1),
      .hist_ghist_p1     (hist_ghist_p1),
      .hist_path_p1      (hist_path_p1),
      .hist_sc_short_p1  (hist_sc_short_p1),
      .hist_sc_long_p1   (hist_sc_long_p1),
      .hist_loop_cnt_p2  (hist_loop_cnt_p2),
      .hist_repairing    (hist_repairing),
      .hist_w1d_row_rt   (hist_w1d_row_rt),
      .hist_rs_valid_rt  (hist_rs_valid_rt),
      .hist_rs_out_rt    (hist_rs_out_rt),
      .hist_ghist_rt     (hist_ghist_rt),
      .hist_path_rt      (hist_path_rt),
      .hist_loop_cnt_rt  (hist_loop_cnt_rt),
      .hist_sc_short_rt  (hist_sc_short_rt),
      .hist_sc_long_rt   (hist_sc_long_rt),
      .hist_events       (hist_events)
  );

  // ===========================================================================
  // Fetch target queue
  // ===========================================================================
  akb_ftq #(
      .FTQ_DEPTH(FTQ_DEPTH)
  ) u_ftq (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .ctl_ready           (ctl_ready),
      .ctl_two_hart        (ctl_two_hart),
      .fetch_valid_o       (fetch_valid_o),
      .fetch_hart_o        (fetch_hart_o),
      .fetch_ftq_idx_o     (fetch_ftq_idx_o),
      .fetch_role_o        (fetch_role_o),
      .fetch_pc_o          (fetch_pc_o),
      .fetch_end_o         (fetch_end_o),
      .fetch_cross_o       (fetch_cross_o),
      .fetch_slot_valid_o  (fetch_slot_valid_o),
      .fetch_slot_offset_o (fetch_slot_offset_o),
      .fetch_slot_taken_o  (fetch_slot_taken_o),
      .fetch_next_pc_o     (fetch_next_pc_o),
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
      .ftq_free_cmt_n      (ftq_free_cmt_n),
      .ftq_tail_idx        (ftq_tail_idx),
      .ftq_head_idx        (ftq_head_idx),
      .ftq_nonblank        (ftq_nonblank),
      .ftq_empty           (ftq_empty),
      .ftq_rd_valid_rd     (ftq_rd_valid_rd),
      .ftq_rd_exe_rd       (ftq_rd_exe_rd),
      .ftq_rd_all_rd       (ftq_rd_all_rd),
      .ftq_rd_idx_rd       (ftq_rd_idx_rd),
      .ftq_rd_off_rd       (ftq_rd_off_rd),
      .ftq_rd_taken_rd     (ftq_rd_taken_rd),
      .ftq_rd_type_rd      (ftq_rd_type_rd),
      .ftq_rd_next_pc_rd   (ftq_rd_next_pc_rd),
      .ftq_rd_ckpt_valid_rd(ftq_rd_ckpt_valid_rd),
      .ftq_rd_ras_ptr_rd   (ftq_rd_ras_ptr_rd),
      .ftq_rd_ras_top_rd   (ftq_rd_ras_top_rd),
      .ftq_rd_ras_op_rd    (ftq_rd_ras_op_rd),
      .ftq_rd_ras_push_rd  (ftq_rd_ras_push_rd),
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
      .ftq_events          (ftq_events)
  );

  // ===========================================================================
  // Training
  // ===========================================================================
  akb_train #(
      .FTQ_DEPTH(FTQ_DEPTH),
      .RS_DEPTH (RS_DEPTH)
  ) u_train (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .ctl_level          (ctl_level),
      .ctl_key0           (ctl_key0),
      .ctl_key1           (ctl_key1),
      .ctl_sweep          (ctl_sweep),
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
      .trn_level_high     (trn_level_high),
      .trn_empty          (trn_empty),
      .trn_drop           (trn_drop),
      .trn_bfn_rd0_valid  (trn_bfn_rd0_valid),
      .trn_bfn_bst_rvalid (trn_bfn_bst_rvalid),
      .trn_bfn_bst_row    (trn_bfn_bst_row),
      .trn_bfn_rd1_valid  (trn_bfn_rd1_valid),
      .trn_bfn_w2d_rvalid (trn_bfn_w2d_rvalid),
      .trn_bfn_w2d_row    (trn_bfn_w2d_row),
      .trn_bfn_w1d_word   (trn_bfn_w1d_word),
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
      .trn_sc_rvalid      (trn_sc_rvalid),
      .trn_sc_bias_row    (trn_sc_bias_row),
      .trn_sc_short_row   (trn_sc_short_row),
      .trn_sc_long_row    (trn_sc_long_row),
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
      .trn_loop_hot       (trn_loop_hot),
      .trn_loop_cnt       (trn_loop_cnt),
      .trn_loop_alloc     (trn_loop_alloc),
      .trn_loop_next      (trn_loop_next),
      .trn_btb_valid      (trn_btb_valid),
      .trn_btb_set        (trn_btb_set),
      .trn_btb_way        (trn_btb_way),
      .trn_btb_alloc      (trn_btb_alloc),
      .trn_btb_valid_ways (trn_btb_valid_ways),
      .trn_btb_entry      (trn_btb_entry),
      .trn_btb_pc         (trn_btb_pc),
      .trn_btb_s1_new     (trn_btb_s1_new),
      .trn_btb_s1_target  (trn_btb_s1_target),
      .trn_btb_s1_near    (trn_btb_s1_near),
      .trn_btb_s1_disp    (trn_btb_s1_disp),
      .trn_ind_valid      (trn_ind_valid),
      .trn_ind_idx        (trn_ind_idx),
      .trn_ind_entry      (trn_ind_entry),
      .trn_events         (trn_events)
  );

endmodule
