// =============================================================================
// akb_ras_bind.sv
// Binds the return stack checker
// =============================================================================

bind akb_ras akb_ras_chk #(
    .RAS_DEPTH(RAS_DEPTH)
) u_akb_ras_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .pipe_valid_p1       (pipe_valid_p1),
    .pipe_hart_p1        (pipe_hart_p1),
    .pipe_pc_p1          (pipe_pc_p1),
    .pipe_blank_p1       (pipe_blank_p1),
    .pipe_slot_valid_p1  (pipe_slot_valid_p1),
    .pipe_slot_off_p1    (pipe_slot_off_p1),
    .pipe_slot_type_p1   (pipe_slot_type_p1),
    .pipe_slot_cmp_p1    (pipe_slot_cmp_p1),
    .pipe_reach_p1       (pipe_reach_p1),
    .pipe_taken_p1       (pipe_taken_p1),
    .pipe_p1_disc_b      (pipe_p1_disc_b),
    .pipe_valid_p2       (pipe_valid_p2),
    .pipe_hart_p2        (pipe_hart_p2),
    .pipe_valid_p3       (pipe_valid_p3),
    .pipe_hart_p3        (pipe_hart_p3),
    .pipe_p3_override    (pipe_p3_override),
    .pipe_blk_p3         (pipe_blk_p3),
    .pipe_cmt_valid      (pipe_cmt_valid),
    .ftq_rd_valid_rd     (ftq_rd_valid_rd),
    .ftq_rd_all_rd       (ftq_rd_all_rd),
    .ftq_rd_ckpt_valid_rd(ftq_rd_ckpt_valid_rd),
    .ftq_rd_ras_ptr_rd   (ftq_rd_ras_ptr_rd),
    .ftq_rd_ras_top_rd   (ftq_rd_ras_top_rd),
    .ftq_rd_ras_op_rd    (ftq_rd_ras_op_rd),
    .ftq_rd_ras_push_rd  (ftq_rd_ras_push_rd),
    .ras_top_p1          (ras_top_p1),
    .ras_next_p1         (ras_next_p1),
    .ras_ckpt_ptr_p3     (ras_ckpt_ptr_p3),
    .ras_ckpt_top_p3     (ras_ckpt_top_p3),
    .ras_ptr_q           (ras_ptr_q),
    .ras_stack_q         (ras_stack_q)
);
