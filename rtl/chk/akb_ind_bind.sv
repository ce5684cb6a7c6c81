// =============================================================================
// akb_ind_bind.sv
// Binds the checker into the indirect predictor
// =============================================================================

bind akb_ind akb_ind_chk u_akb_ind_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctl_key0          (ctl_key0),
    .ctl_key1          (ctl_key1),
    .ctl_sweep         (ctl_sweep),
    .pipe_valid_p1     (pipe_valid_p1),
    .pipe_hart_p1      (pipe_hart_p1),
    .pipe_blank_p1     (pipe_blank_p1),
    .pipe_slot_valid_p1(pipe_slot_valid_p1),
    .pipe_slot_type_p1 (pipe_slot_type_p1),
    .pipe_valid_p2     (pipe_valid_p2),
    .pipe_pc_p3        (pipe_pc_p3),
    .trn_ind_valid     (trn_ind_valid),
    .trn_ind_idx       (trn_ind_idx),
    .ind_wr_ready      (ind_wr_ready),
    .ind_rd_p2         (ind_rd_p2),
    .ind_idx_p2        (ind_idx_p2),
    .ind_rd_p3         (ind_rd_p3),
    .ind_wr_go_tr      (ind_wr_go_tr),
    .ind_ram_en        (ind_ram_en),
    .ind_ram_we        (ind_ram_we),
    .ind_hit_p3        (ind_hit_p3),
    .ind_entry_p3      (ind_entry_p3),
    .ind_target_p3     (ind_target_p3)
);
