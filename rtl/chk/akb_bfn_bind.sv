// =============================================================================
// akb_bfn_bind.sv
// Binds the checker into the neural direction predictor
// =============================================================================

bind akb_bfn akb_bfn_chk #(
    .RS_DEPTH(RS_DEPTH)
) u_akb_bfn_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctl_level        (ctl_level),
    .ctl_sweep        (ctl_sweep),
    .bfn_read_p0      (bfn_read_p0),
    .bfn_read_p1      (bfn_read_p1),
    .bfn_wread_p1     (bfn_wread_p1),
    .bfn_neural_p2    (bfn_neural_p2),
    .pipe_off_p0      (pipe_pc_p0[3:0]),
    .bfn_bst_rdata    (bfn_bst_rdata),
    .pipe_btb_dir_p3  (pipe_btb_dir_p3),
    .loop_use_p3      (loop_use_p3),
    .loop_pred_p3     (loop_pred_p3),
    .trn_bfn_rd0_valid(trn_bfn_rd0_valid),
    .trn_bfn_rd1_valid(trn_bfn_rd1_valid),
    .trn_bfn_bst_we   (trn_bfn_bst_we),
    .trn_bfn_w2d_we   (trn_bfn_w2d_we),
    .trn_bfn_w1d_we   (trn_bfn_w1d_we),
    .trn_bfn_theta_we (trn_bfn_theta_we),
    .trn_bfn_theta    (trn_bfn_theta),
    .trn_bfn_tc       (trn_bfn_tc),
    .bfn_status_p1    (bfn_status_p1),
    .bfn_dir_p3       (bfn_dir_p3),
    .bfn_src_p3       (bfn_src_p3),
    .bfn_status_p3    (bfn_status_p3),
    .bfn_sum_p3       (bfn_sum_p3),
    .bfn_theta        (bfn_theta),
    .bfn_tc           (bfn_tc),
    .bfn_rd0_grant    (bfn_rd0_grant),
    .bfn_rd1_grant    (bfn_rd1_grant),
    .bfn_bst_row_p0   (bfn_bst_row_p0),
    .bfn_w2d_row_p1   (bfn_w2d_row_p1),
    .bfn_w1d_row_p1   (hist_w1d_row_p1),
    .trn_bfn_bst_wrow (trn_bfn_bst_wrow),
    .trn_bfn_w2d_wrow (trn_bfn_w2d_wrow),
    .trn_bfn_w1d_wrow (trn_bfn_w1d_wrow)
);
