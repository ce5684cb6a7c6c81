// =============================================================================
// akb_top_bind.sv
// Binds the cross-unit checker into the top level
// =============================================================================

bind akb_top akb_top_chk u_akb_top_chk (
    .clk             (clk),
    .rst_n           (rst_sync_n),
    .pipe_valid_p2   (pipe_valid_p2),
    .pipe_hart_p2    (pipe_hart_p2),
    .pipe_valid_p3   (pipe_valid_p3),
    .pipe_hart_p3    (pipe_hart_p3),
    .pipe_p3_override(pipe_p3_override),
    .pipe_park_commit(u_pipe.pipe_park_commit),
    .hist_flush      ({u_hist.g_hart[1].hist_flush, u_hist.g_hart[0].hist_flush}),
    .hist_base_we    ({u_hist.g_hart[1].hist_base_we, u_hist.g_hart[0].hist_base_we}),
    .hist_final_we   ({u_hist.g_hart[1].hist_final_we, u_hist.g_hart[0].hist_final_we}),
    .hist_final_cnt_q(u_hist.hist_final_cnt_q),
    .loop_trip_sel_p2(u_loop.u_look.loop_trip_sel_p2),
    .loop_hit_p3     (loop_hit_p3),
    .loop_id_p3      (loop_id_p3),
    .loop_dir_p3     (loop_dir_p3),
    .loop_pred_p3    (loop_pred_p3)
);
