// =============================================================================
// akb_ctl_bind.sv
// Binds the control checker
// =============================================================================

bind akb_ctl akb_ctl_chk u_akb_ctl_chk (
    .clk               (clk),
    .rst_n             (rst_n),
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
    .ctl_ready         (ctl_ready),
    .ctl_level         (ctl_level),
    .ctl_two_hart      (ctl_two_hart),
    .ctl_sc_en         (ctl_sc_en),
    .ctl_keyed_q       (ctl_keyed_q),
    .ctl_key0          (ctl_key0),
    .ctl_key1          (ctl_key1),
    .ctl_sweep         (ctl_sweep),
    .ctl_sweep_row     (ctl_sweep_row),
    .ctl_drain         (ctl_drain),
    .ctl_hart_hold     (ctl_hart_hold),
    .ctl_clk_en_neural (ctl_clk_en_neural),
    .ctl_clk_en_loop   (ctl_clk_en_loop),
    .ctl_pmu_event     (ctl_pmu_event)
);
