// =============================================================================
// akb_l0_bind.sv
// Binds the checker into the L0 predictor
// =============================================================================

bind akb_l0 akb_l0_chk #(
    .LE_W        (LE_W),
    .LE_PC_LSB   (LE_PC_LSB),
    .LE_END_BIT  (LE_END_BIT),
    .LE_S0V_BIT  (LE_S0V_BIT),
    .LE_S0CTR_LSB(LE_S0CTR_LSB),
    .LE_S0TGT_LSB(LE_S0TGT_LSB),
    .LE_S1TYP_LSB(LE_S1TYP_LSB),
    .LE_S1OFF_LSB(LE_S1OFF_LSB),
    .LE_S1CMP_BIT(LE_S1CMP_BIT),
    .LE_S1CTR_LSB(LE_S1CTR_LSB),
    .LE_S1TGT_LSB(LE_S1TGT_LSB),
    .LE_NEXT_LSB (LE_NEXT_LSB)
) u_akb_l0_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ctl_sweep      (ctl_sweep),
    .pipe_valid_p0  (pipe_valid_p0),
    .pipe_blank_p0  (pipe_blank_p0),
    .ftq_rd_valid_rd(ftq_rd_valid_rd),
    .ctl_key0       (ctl_key0),
    .ctl_key1       (ctl_key1),
    .pipe_cmt_valid (pipe_cmt_valid),
    .pipe_cmt_hart  (pipe_cmt_hart),
    .pipe_cmt_blank ({pipe_cmt_entry[CE_W+AKB_CE_BLANK_BIT], pipe_cmt_entry[AKB_CE_BLANK_BIT]}),
    .l0_match_p0    (l0_match_p0),
    .l0_hit_p0      (l0_hit_p0),
    .l0_next_pc_p0  (l0_next_pc_p0),
    .l0_an_valid_p0 (l0_an_valid_p0),
    .l0_hit_entry_p0(l0_hit_entry_p0),
    .l0_cmt_p4      (l0_cmt_p4),
    .l0_match0_p4   (l0_match0_p4),
    .l0_match1_p4   (l0_match1_p4),
    .l0_cmt_pc_p4   (l0_cmt_pc_p4),
    .l0_hit0_p4     (l0_hit0_p4),
    .l0_hit1_p4     (l0_hit1_p4),
    .l0_wr0_p4      (l0_wr0_p4),
    .l0_wr1_p4      (l0_wr1_p4),
    .l0_wr_idx0_p4  (l0_wr_idx0_p4),
    .l0_wr_idx1_p4  (l0_wr_idx1_p4),
    .l0_victim0_p4  (l0_victim0_p4),
    .l0_victim1_p4  (l0_victim1_p4),
    .l0_valid_q     (l0_valid_q),
    .l0_an_valid_q  (l0_an_valid_q),
    .l0_lru_q       (l0_lru_q),
    .l0_rec_valid_q (l0_rec_valid_q)
);
