// =============================================================================
// akb_btb_bind.sv
// Binds the checker into the main BTB
// =============================================================================

bind akb_btb akb_btb_chk u_akb_btb_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctl_key0          (ctl_key0),
    .ctl_key1          (ctl_key1),
    .ctl_sweep         (ctl_sweep),
    .pipe_valid_p0     (pipe_valid_p0),
    .pipe_blank_p0     (pipe_blank_p0),
    .pipe_pc_p1        (pipe_pc_p1),
    .trn_btb_valid     (trn_btb_valid),
    .trn_btb_set       (trn_btb_set),
    .trn_btb_alloc     (trn_btb_alloc),
    .trn_btb_valid_ways(trn_btb_valid_ways),
    .trn_btb_entry     (trn_btb_entry),
    .trn_btb_pc        (trn_btb_pc),
    .trn_btb_s1_new    (trn_btb_s1_new),
    .trn_btb_s1_target (trn_btb_s1_target),
    .btb_wr_ready      (btb_wr_ready),
    .btb_rd_p0         (btb_rd_p0),
    .btb_set_p0        (btb_set_p0),
    .btb_rd_p1         (btb_rd_p1),
    .btb_hart_p1       (btb_hart_p1),
    .btb_wr_go_tr      (btb_wr_go_tr),
    .btb_wr_way_tr     (btb_wr_way_tr),
    .btb_wdata_tr      (btb_wdata_tr),
    .btb_ram_en        (btb_ram_en),
    .btb_ram_we        (btb_ram_we),
    .btb_lfsr_q        (btb_lfsr_q),
    .btb_far_table     (btb_far_table),
    .btb_way_match_p1  (btb_way_match_p1),
    .btb_hit_p1        (btb_hit_p1),
    .btb_way_p1        (btb_way_p1),
    .btb_valid_ways_p1 (btb_valid_ways_p1),
    .btb_entry_p1      (btb_entry_p1),
    .btb_s0_valid_p1   (btb_s0_valid_p1),
    .btb_s1_type_p1    (btb_s1_type_p1),
    .btb_s0_target_p1  (btb_s0_target_p1),
    .btb_s1_target_p1  (btb_s1_target_p1)
);
