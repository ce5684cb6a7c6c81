// =============================================================================
// akb_loop_bind.sv
// Binds the checker into the loop predictor
// =============================================================================

bind akb_loop akb_loop_chk u_akb_loop_chk (
    .clk                (clk),
    .clk_tables         (clk_tables),
    .rst_n              (rst_n),
    .ctl_level          (ctl_level),
    .ctl_sweep          (ctl_sweep),
    .trn_loop_valid     (trn_loop_valid),
    .trn_loop_slot_valid(trn_loop_slot_valid),
    .trn_loop_id        (trn_loop_id),
    .trn_loop_hot       (trn_loop_hot),
    .loop_look_p2       (loop_look_p2),
    .loop_match_p2      (loop_match_p2),
    .loop_entry_p2      (loop_entry_p2),
    .loop_older_inc_p3  (loop_older_inc_p3),
    .loop_older_zero_p3 (loop_older_zero_p3),
    .pipe_cmt_valid     (pipe_cmt_valid),
    .pipe_cmt_entry     (pipe_cmt_entry),
    .loop_valid         (loop_valid),
    .loop_trip          (loop_trip),
    .loop_conf          (loop_conf),
    .loop_we_tr         (loop_we_tr),
    .loop_new_tr        (loop_new_tr),
    .loop_wid_tr        (loop_wid_tr),
    .loop_hit_p3        (loop_hit_p3),
    .loop_id_p3         (loop_id_p3),
    .loop_dir_p3        (loop_dir_p3),
    .loop_use_p3        (loop_use_p3),
    .loop_pred_p3       (loop_pred_p3)
);
