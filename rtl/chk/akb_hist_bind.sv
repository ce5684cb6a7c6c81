// =============================================================================
// akb_hist_bind.sv
// Binds the history unit checker
// =============================================================================

bind akb_hist akb_hist_chk #(
    .FTQ_DEPTH    (FTQ_DEPTH),
    .RS_DEPTH     (RS_DEPTH),
    .SNAP_INTERVAL(SNAP_INTERVAL)
) u_akb_hist_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ctl_key0        (ctl_key0),
    .ctl_key1        (ctl_key1),
    .pipe_valid_p1   (pipe_valid_p1),
    .pipe_hart_p1    (pipe_hart_p1),
    .pipe_blank_p1   (pipe_blank_p1),
    .pipe_p1_disc_b  (pipe_p1_disc_b),
    .pipe_hart_p3    (pipe_hart_p3),
    .pipe_p3_override(pipe_p3_override),
    .pipe_cmt_valid  (pipe_cmt_valid),
    .pipe_cmt_hart   (pipe_cmt_hart),
    .pipe_cmt_idx    (pipe_cmt_idx),
    .pipe_cmt_entry  (pipe_cmt_entry),
    .ftq_head_idx    (ftq_head_idx),
    .ftq_rd_valid_rd (ftq_rd_valid_rd),
    .ftq_rd_all_rd   (ftq_rd_all_rd),
    .ftq_rd_idx_rd   (ftq_rd_idx_rd),
    .ftq_rt_valid    (ftq_rt_valid),
    .ftq_rt_hart     (ftq_rt_hart),
    .ftq_rt_idx      (ftq_rt_idx),
    .ftq_rt_entry    (ftq_rt_entry),
    .hist_repairing  (hist_repairing),
    .hist_events     (hist_events),
    .hist_key0_q     (hist_key0_q),
    .hist_key1_q     (hist_key1_q),
    .hist_spec_q     (hist_spec_q),
    .hist_final_q    (hist_final_q),
    .hist_rep_q      (hist_rep_q)
);
