// =============================================================================
// akb_ftq_bind.sv : Binds the fetch target queue checker
// =============================================================================

bind akb_ftq akb_ftq_chk #(
    .FTQ_DEPTH(FTQ_DEPTH)
) u_akb_ftq_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctl_ready           (ctl_ready),
    .ctl_two_hart        (ctl_two_hart),
    .ftq_two_hart_q      (ftq_two_hart_q),
    .ftq_head_q          (ftq_head_q),
    .ftq_tail_q          (ftq_tail_q),
    .ftq_fptr_q          (ftq_fptr_q),
    .ftq_count_q         (ftq_count_q),
    .ftq_pend_q          (ftq_pend_q),
    .ftq_size            (ftq_size),
    .ftq_base            (ftq_base),
    .ftq_last            (ftq_last),
    .ftq_vld_q           (ftq_vld_q),
    .ftq_discard         (ftq_discard),
    .ftq_empty           (ftq_empty),
    .ftq_free            (ftq_free),
    .fetch_valid_o       (fetch_valid_o),
    .fetch_hart_o        (fetch_hart_o),
    .fetch_ftq_idx_o     (fetch_ftq_idx_o),
    .fetch_pc_o          (fetch_pc_o),
    .fetch_end_o         (fetch_end_o),
    .fetch_cross_o       (fetch_cross_o),
    .fetch_slot_valid_o  (fetch_slot_valid_o),
    .fetch_slot_offset_o (fetch_slot_offset_o),
    .fetch_slot_taken_o  (fetch_slot_taken_o),
    .fetch_next_pc_o     (fetch_next_pc_o),
    .fetch_stall_i       (fetch_stall_i),
    .pipe_cmt_valid      (pipe_cmt_valid),
    .pipe_cmt_hart       (pipe_cmt_hart),
    .ftq_rd_valid_rd     (ftq_rd_valid_rd),
    .ftq_rd_all_rd       (ftq_rd_all_rd),
    .ftq_rd_ckpt_valid_rd(ftq_rd_ckpt_valid_rd),
    .ftq_rd_ras_op_rd    (ftq_rd_ras_op_rd),
    .ftq_rt_valid        (ftq_rt_valid),
    .ftq_rt_hart         (ftq_rt_hart),
    .ftq_rt_idx          (ftq_rt_idx),
    .ftq_rt_ignored      (ftq_rt_ignored),
    .ftq_rt_held         (ftq_rt_held),
    .ftq_rq_overflow     (ftq_rq_overflow)
);
