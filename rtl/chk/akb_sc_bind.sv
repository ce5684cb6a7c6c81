// =============================================================================
// akb_sc_bind.sv
// Binds the checker into the statistical corrector
// =============================================================================

bind akb_sc akb_sc_chk u_akb_sc_chk (
    .clk                (clk),
    .clk_tables         (clk_tables),
    .rst_n              (rst_n),
    .ctl_sweep          (ctl_sweep),
    .ctl_sweep_row      (ctl_sweep_row),
    .bfn_wread_p1       (bfn_wread_p1),
    .bfn_rd1_grant      (bfn_rd1_grant),
    .sc_read_p1         (sc_read_p1),
    .sc_half_p1         (sc_half_p1),
    .sc_bias_row_p1     (sc_bias_row_p1),
    .hist_sc_short_p1   (hist_sc_short_p1),
    .hist_sc_long_p1    (hist_sc_long_p1),
    .sc_half_p2         (sc_half_p2),
    .sc_bias_half_rdata (sc_bias_half_rdata),
    .sc_short_half_rdata(sc_short_half_rdata),
    .sc_long_half_rdata (sc_long_half_rdata),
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
    .sc_sign_p3         (sc_sign_p3),
    .sc_conf_p3         (sc_conf_p3),
    .sc_bias_rdata_tr   (sc_bias_rdata_tr),
    .sc_short_rdata_tr  (sc_short_rdata_tr),
    .sc_long_rdata_tr   (sc_long_rdata_tr),
    .sc_theta           (sc_theta),
    .sc_tc              (sc_tc)
);
