// =============================================================================
// akb_formal_sva_bind.sv
// Binds the proof properties for simulation
// =============================================================================

bind akb_hist akb_fv_rs_sva #(
    .RS_DEPTH(RS_DEPTH)
) u_fv_rs_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .hist_spec_q (hist_spec_q),
    .hist_final_q(hist_final_q),
    .hist_rep_q  (hist_rep_q)
);

bind akb_fv_repair_prop akb_fv_repair_sva #(
    .RS_DEPTH (RS_DEPTH),
    .RAS_DEPTH(RAS_DEPTH)
) u_fv_repair_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .rd_valid      (rd_valid),
    .pend_q        (pend_q),
    .hist_repairing(hist_repairing),
    .hist_spec_q   (hist_spec_q),
    .hist_final_q  (hist_final_q),
    .hist_rep_q    (hist_rep_q),
    .exp_hist      (sva_exp_hist),
    .shadow_rep    (sva_rep),
    .final_cnt     (sva_final_cnt),
    .rep_cnt       (sva_rep_cnt),
    .exp_cnt       (sva_exp_cnt),
    .shadow_rep_cnt(sva_shadow_rep_cnt),
    .ras_ptr_q     (ras_ptr_q),
    .exp_ptr       (sva_exp_ptr),
    .model_ptr     (sva_model_ptr),
    .ras_stack_q   (ras_stack_q),
    .model_stack   (sva_model_stack),
    .written       (sva_written)
);

bind akb_fv_train_prop akb_fv_train_sva #(
    .FTQ_DEPTH(FTQ_DEPTH)
) u_fv_train_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .ftq_free        (ftq_free),
    .ftq_count       (ftq_count),
    .ftq_mode        (ftq_mode),
    .trn_pending     (trn_pending),
    .queue_ok        (queue_ok),
    .rt_ok           (rt_ok),
    .exp_rt          (exp_rt),
    .held            (held_q),
    .orphan          (orphan_q),
    .rt_second       (rt_job && role0 == 2'd2),
    .trn_commit_valid(trn_commit_valid),
    .trn_bfn_bst_we  (trn_bfn_bst_we),
    .trn_bfn_bst_wrow(trn_bfn_bst_wrow),
    .front_lanes     (front.lanes),
    .front_rows      ({front.row_b, front.row_a}),
    .jobs_q          (jobs_q),
    .trn_drop        (trn_drop),
    .trn_empty       (trn_empty),
    .job_arrive      (arrive_q[1])
);

bind akb_fv_progress_top akb_fv_progress_sva u_fv_progress_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .ftq_rd_valid_rd (ftq_rd_valid_rd),
    .issue           (issue),
    .pipe_valid_p0   (pipe_valid_p0),
    .wait_q          (wait_q),
    .pipe_eligible_p0(pipe_eligible_p0),
    .pipe_first_p0   (pipe_first_p0),
    .pipe_hart_p0    (pipe_hart_p0),
    .older           (older_q)
);
