// =============================================================================
// akb_fv_rs_top.sv
// Recency stack proof on the history unit
// =============================================================================

module akb_fv_rs_top #(
    parameter int FTQ_DEPTH     = 4,
    parameter int RS_DEPTH      = 4,
    parameter int SNAP_INTERVAL = 2,
    parameter int COPY_MASK     = 7,
    parameter int KIND_MASK     = 7
) (
    input logic         clk,
    input logic         rst_n,
    input logic [ 31:0] ctl_key0,
    input logic [ 31:0] ctl_key1,
    input logic         ctl_two_hart,
    input logic [  1:0] pipe_valid_p1,
    input logic         pipe_hart_p1,
    input logic [ 93:0] pipe_pc_p1,
    input logic         pipe_blank_p1,
    input logic [  3:0] pipe_slot_valid_p1,
    input logic [ 15:0] pipe_slot_off_p1,
    input logic [ 11:0] pipe_slot_type_p1,
    input logic [  3:0] pipe_reach_p1,
    input logic [  3:0] pipe_taken_p1,
    input logic         pipe_p1_disc_b,
    input logic [  7:0] bfn_status_p1,
    input logic [ 23:0] loop_id_p2,
    input logic         pipe_hart_p3,
    input logic         pipe_p3_override,
    input logic [683:0] pipe_blk_p3,
    input logic [  1:0] pipe_park_valid,
    input logic [  1:0] pipe_park_load,
    input logic [  1:0] pipe_cmt_valid,
    input logic         pipe_cmt_hart,
    input logic [ 11:0] pipe_cmt_idx,
    input logic [683:0] pipe_cmt_entry,
    input logic [ 11:0] ftq_head_idx,
    input logic [  1:0] ftq_rd_valid_rd,
    input logic [  1:0] ftq_rd_all_rd,
    input logic [ 11:0] ftq_rd_idx_rd,
    input logic [  7:0] ftq_rd_off_rd,
    input logic [  1:0] ftq_rd_taken_rd,
    input logic [  5:0] ftq_rd_type_rd,
    input logic [  1:0] ftq_rt_valid,
    input logic         ftq_rt_hart,
    input logic [ 11:0] ftq_rt_idx,
    input logic [  7:0] ftq_rt_outcome,
    input logic [683:0] ftq_rt_entry
);

  logic [1:0] hist_repairing;

  // ==========================================================================
  // History unit
  // ==========================================================================

  akb_hist #(
      .FTQ_DEPTH    (FTQ_DEPTH),
      .RS_DEPTH     (RS_DEPTH),
      .SNAP_INTERVAL(SNAP_INTERVAL)
  ) u_hist (
      .clk               (clk),
      .rst_n             (rst_n),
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
      .hist_w1d_row_p1   (),
      .hist_rs_valid_p1  (),
      .hist_rs_out_p1    (),
      .hist_ghist_p1     (),
      .hist_path_p1      (),
      .hist_sc_short_p1  (),
      .hist_sc_long_p1   (),
      .hist_loop_cnt_p2  (),
      .hist_repairing    (hist_repairing),
      .hist_w1d_row_rt   (),
      .hist_rs_valid_rt  (),
      .hist_rs_out_rt    (),
      .hist_ghist_rt     (),
      .hist_path_rt      (),
      .hist_loop_cnt_rt  (),
      .hist_sc_short_rt  (),
      .hist_sc_long_rt   (),
      .hist_events       ()
  );

  // ==========================================================================
  // Input rules and properties
  // ==========================================================================

  akb_fv_hist_env #(
      .FTQ_DEPTH(FTQ_DEPTH)
  ) u_env (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctl_two_hart    (ctl_two_hart),
      .pipe_valid_p1   (pipe_valid_p1),
      .pipe_hart_p1    (pipe_hart_p1),
      .pipe_hart_p3    (pipe_hart_p3),
      .pipe_p3_override(pipe_p3_override),
      .pipe_cmt_valid  (pipe_cmt_valid),
      .pipe_cmt_hart   (pipe_cmt_hart),
      .pipe_cmt_idx    (pipe_cmt_idx),
      .ftq_head_idx    (ftq_head_idx),
      .ftq_rd_valid_rd (ftq_rd_valid_rd),
      .ftq_rd_all_rd   (ftq_rd_all_rd),
      .ftq_rd_idx_rd   (ftq_rd_idx_rd),
      .ftq_rt_valid    (ftq_rt_valid),
      .ftq_rt_hart     (ftq_rt_hart),
      .ftq_rt_idx      (ftq_rt_idx),
      .hist_repairing  (hist_repairing),
      .env_head        (),
      .env_tail        (),
      .env_count       ()
  );

  akb_fv_rs_prop #(
      .RS_DEPTH (RS_DEPTH),
      .COPY_MASK(COPY_MASK),
      .KIND_MASK(KIND_MASK)
  ) u_prop (
      .clk         (clk),
      .rst_n       (rst_n),
      .hist_spec_q (u_hist.hist_spec_q),
      .hist_final_q(u_hist.hist_final_q),
      .hist_rep_q  (u_hist.hist_rep_q)
  );

endmodule
