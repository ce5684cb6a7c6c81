// =============================================================================
// akb_ftq_tb.sv
// Self-checking FTQ testbench with a queue model
// =============================================================================

module akb_ftq_tb #(
    parameter int FTQ_DEPTH = 48
);

  `include "akb_defs.vh"

  localparam int CE_W = AKB_CE_W;
  localparam int PC_W = AKB_PC_W;
  localparam int HALF = FTQ_DEPTH / 2;
  localparam int PHASE_CYCLES = 6000;
  localparam int MAX_ERRORS = 20;

  // The FTQ keeps no L0 fields
  localparam logic [CE_W-1:0] CE_L0_MASK = {{(CE_W - 6) {1'b0}}, 6'h3F} << AKB_CE_L0HIT_BIT;

  typedef struct packed {
    logic        valid;
    logic        hart;
    logic [5:0]  idx;
    logic [3:0]  off;
    logic        all;
    logic        branch;
    logic        taken;
    logic [2:0]  btype;
    logic        cmp;
    logic [46:0] next;
  } redirect_t;

  typedef struct packed {
    logic [1:0]  valid;
    logic        hart;
    logic [11:0] idx;
    logic [7:0]  outcome;
  } retire_t;

  // ===========================================================================
  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic         ctl_ready;
  logic         ctl_two_hart;
  logic [  1:0] fetch_valid_o;
  logic         fetch_hart_o;
  logic [ 11:0] fetch_ftq_idx_o;
  logic [  3:0] fetch_role_o;
  logic [ 95:0] fetch_pc_o;
  logic [  7:0] fetch_end_o;
  logic [  1:0] fetch_cross_o;
  logic [  3:0] fetch_slot_valid_o;
  logic [ 15:0] fetch_slot_offset_o;
  logic [  3:0] fetch_slot_taken_o;
  logic [ 95:0] fetch_next_pc_o;
  logic [  1:0] fetch_stall_i;
  logic         dec_valid_i;
  logic         dec_hart_i;
  logic [  5:0] dec_ftq_idx_i;
  logic [  3:0] dec_offset_i;
  logic         dec_kind_i;
  logic [ 47:0] dec_next_pc_i;
  logic         dec_call_i;
  logic         dec_compressed_i;
  logic         exe_valid_i;
  logic         exe_hart_i;
  logic [  5:0] exe_ftq_idx_i;
  logic [  3:0] exe_offset_i;
  logic         exe_taken_i;
  logic [ 47:0] exe_next_pc_i;
  logic [  2:0] exe_type_i;
  logic         exe_compressed_i;
  logic [  1:0] ret_valid_i;
  logic         ret_hart_i;
  logic [ 11:0] ret_ftq_idx_i;
  logic [  7:0] ret_outcome_i;
  logic [  1:0] pipe_cmt_valid;
  logic         pipe_cmt_hart;
  logic [  3:0] pipe_cmt_role;
  logic [683:0] pipe_cmt_entry;
  logic [ 11:0] ftq_free;
  logic [ 35:0] ftq_free_cmt_n;
  logic [ 11:0] ftq_free_n;
  logic [ 11:0] ftq_tail_idx;
  logic [ 11:0] ftq_head_idx;
  logic         ftq_nonblank;
  logic         ftq_empty;
  logic [  1:0] ftq_rd_valid_rd;
  logic [  1:0] ftq_rd_all_rd;
  logic [  1:0] ftq_rd_exe_rd;
  logic [ 11:0] ftq_rd_idx_rd;
  logic [  7:0] ftq_rd_off_rd;
  logic [  1:0] ftq_rd_taken_rd;
  logic [  5:0] ftq_rd_type_rd;
  logic [ 93:0] ftq_rd_next_pc_rd;
  logic [  1:0] ftq_rd_ckpt_valid_rd;
  logic [  9:0] ftq_rd_ras_ptr_rd;
  logic [ 93:0] ftq_rd_ras_top_rd;
  logic [  3:0] ftq_rd_ras_op_rd;
  logic [ 93:0] ftq_rd_ras_push_rd;
  logic [  1:0] ftq_bdisc_rd;
  logic [  1:0] ftq_rt_valid;
  logic         ftq_rt_hart;
  logic [ 11:0] ftq_rt_idx;
  logic [  3:0] ftq_rt_role;
  logic [  7:0] ftq_rt_outcome;
  logic [683:0] ftq_rt_entry;
  logic [ 93:0] ftq_rt_next_pc;
  logic [  1:0] ftq_rt_disc_valid;
  logic [  7:0] ftq_rt_disc_off;
  logic [  5:0] ftq_rt_disc_type;
  logic [  1:0] ftq_rt_disc_cmp;
  logic [  1:0] ftq_rt_disc_taken;
  logic [ 25:0] ftq_events;

  akb_ftq #(
      .FTQ_DEPTH(FTQ_DEPTH)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_ready           (ctl_ready),
      .ctl_two_hart        (ctl_two_hart),
      .fetch_valid_o       (fetch_valid_o),
      .fetch_hart_o        (fetch_hart_o),
      .fetch_ftq_idx_o     (fetch_ftq_idx_o),
      .fetch_role_o        (fetch_role_o),
      .fetch_pc_o          (fetch_pc_o),
      .fetch_end_o         (fetch_end_o),
      .fetch_cross_o       (fetch_cross_o),
      .fetch_slot_valid_o  (fetch_slot_valid_o),
      .fetch_slot_offset_o (fetch_slot_offset_o),
      .fetch_slot_taken_o  (fetch_slot_taken_o),
      .fetch_next_pc_o     (fetch_next_pc_o),
      .fetch_stall_i       (fetch_stall_i),
      .dec_valid_i         (dec_valid_i),
      .dec_hart_i          (dec_hart_i),
      .dec_ftq_idx_i       (dec_ftq_idx_i),
      .dec_offset_i        (dec_offset_i),
      .dec_kind_i          (dec_kind_i),
      .dec_next_pc_i       (dec_next_pc_i),
      .dec_call_i          (dec_call_i),
      .dec_compressed_i    (dec_compressed_i),
      .exe_valid_i         (exe_valid_i),
      .exe_hart_i          (exe_hart_i),
      .exe_ftq_idx_i       (exe_ftq_idx_i),
      .exe_offset_i        (exe_offset_i),
      .exe_taken_i         (exe_taken_i),
      .exe_next_pc_i       (exe_next_pc_i),
      .exe_type_i          (exe_type_i),
      .exe_compressed_i    (exe_compressed_i),
      .ret_valid_i         (ret_valid_i),
      .ret_hart_i          (ret_hart_i),
      .ret_ftq_idx_i       (ret_ftq_idx_i),
      .ret_outcome_i       (ret_outcome_i),
      .pipe_cmt_valid      (pipe_cmt_valid),
      .pipe_cmt_hart       (pipe_cmt_hart),
      .pipe_cmt_role       (pipe_cmt_role),
      .pipe_cmt_entry      (pipe_cmt_entry),
      .ftq_free            (ftq_free),
      .ftq_free_cmt_n      (ftq_free_cmt_n),
      .ftq_tail_idx        (ftq_tail_idx),
      .ftq_head_idx        (ftq_head_idx),
      .ftq_nonblank        (ftq_nonblank),
      .ftq_empty           (ftq_empty),
      .ftq_rd_valid_rd     (ftq_rd_valid_rd),
      .ftq_rd_all_rd       (ftq_rd_all_rd),
      .ftq_rd_exe_rd       (ftq_rd_exe_rd),
      .ftq_rd_idx_rd       (ftq_rd_idx_rd),
      .ftq_rd_off_rd       (ftq_rd_off_rd),
      .ftq_rd_taken_rd     (ftq_rd_taken_rd),
      .ftq_rd_type_rd      (ftq_rd_type_rd),
      .ftq_rd_next_pc_rd   (ftq_rd_next_pc_rd),
      .ftq_rd_ckpt_valid_rd(ftq_rd_ckpt_valid_rd),
      .ftq_rd_ras_ptr_rd   (ftq_rd_ras_ptr_rd),
      .ftq_rd_ras_top_rd   (ftq_rd_ras_top_rd),
      .ftq_rd_ras_op_rd    (ftq_rd_ras_op_rd),
      .ftq_rd_ras_push_rd  (ftq_rd_ras_push_rd),
      .ftq_bdisc_rd        (ftq_bdisc_rd),
      .ftq_rt_valid        (ftq_rt_valid),
      .ftq_rt_hart         (ftq_rt_hart),
      .ftq_rt_idx          (ftq_rt_idx),
      .ftq_rt_role         (ftq_rt_role),
      .ftq_rt_outcome      (ftq_rt_outcome),
      .ftq_rt_entry        (ftq_rt_entry),
      .ftq_rt_next_pc      (ftq_rt_next_pc),
      .ftq_rt_disc_valid   (ftq_rt_disc_valid),
      .ftq_rt_disc_off     (ftq_rt_disc_off),
      .ftq_rt_disc_type    (ftq_rt_disc_type),
      .ftq_rt_disc_cmp     (ftq_rt_disc_cmp),
      .ftq_rt_disc_taken   (ftq_rt_disc_taken),
      .ftq_events          (ftq_events)
  );

  // ===========================================================================
  // Model state
  // ===========================================================================
  logic      [CE_W-1:0] m_ce              [64];
  logic      [     9:0] m_disc            [64];
  logic      [     1:0] m_role            [64];
  bit                   m_two;
  int                   m_head            [ 2];
  int                   m_count           [ 2];
  int                   m_loaded          [ 2];
  int                   m_fetched         [ 2];
  bit                   m_win_open        [ 2];
  bit                   m_win_none        [ 2];
  int                   m_win_idx         [ 2];
  int                   m_win_off         [ 2];
  redirect_t            m_dec_q;
  redirect_t            m_exe_q;
  retire_t              m_ret_q;
  int                   m_sent_rt         [ 2];
  bit                   m_cor_valid       [ 2];
  int                   m_cor_idx         [ 2];
  bit                   m_cor_exe         [ 2];

  // Fetch request register
  bit                   m_req_valid       [ 2];
  bit                   m_req_hart;
  int                   m_req_idx         [ 2];
  logic      [     1:0] m_req_role        [ 2];
  logic      [CE_W-1:0] m_req_ce          [ 2];
  bit                   m_last_hart;

  // Results of the current cycle
  bit                   x_acc_dec;
  bit                   x_acc_exe;
  bit                   x_rd_valid        [ 2];
  redirect_t            x_rd              [ 2];
  int                   x_pos_k           [ 2];
  bit                   x_rt_ok           [ 2];
  int                   x_rt_n;
  bit                   x_live            [ 2];
  bit                   x_acc             [ 2];

  // Statistics
  int                   errors;
  int                   checks;
  int                   n_cycles;
  int                   n_acc_dec;
  int                   n_acc_exe;
  int                   n_acc_all;
  int                   n_both_same_hart;
  int                   n_dec_wins;
  int                   n_exe_wins;
  int                   n_window_drop;
  int                   n_not_held_drop;
  int                   n_after_rd        [ 2] [2];
  int                   n_all_with_retire;
  int                   n_all_other_rt;
  int                   n_rt_other_rd;
  int                   n_fetch;
  int                   n_fetch_both;
  int                   n_fetch_carry;
  int                   n_fetch_fill;
  int                   n_retire;
  int                   n_rt_pair;
  int                   n_rt_first;
  int                   n_rt_second;
  int                   n_cmt_pair;
  int                   n_rd_first;
  int                   n_rd_second;
  int                   n_bdisc;
  int                   n_bdisc_rt;
  int                   n_full;
  int                   n_disc;
  int                   n_push;
  int                   n_pop;

  // ===========================================================================
  // Model helpers
  // ===========================================================================
  function automatic int half_size(int h);
    if (m_two) return HALF;
    return (h == 0) ? FTQ_DEPTH : 0;
  endfunction

  function automatic int half_base(int h);
    return (h == 0) ? 0 : HALF;
  endfunction

  function automatic int idx_at(int h, int pos);
    int size = half_size(h);
    if (size == 0) return half_base(h);
    return half_base(h) + ((m_head[h] - half_base(h) + pos) % size);
  endfunction

  // Position from the head, or -1 when the index is not held by the hart
  function automatic int held_pos(int h, int idx);
    int size = half_size(h);
    int pos;
    if (size == 0) return -1;
    if (idx < half_base(h) || idx >= half_base(h) + size) return -1;
    pos = (idx - m_head[h] + size) % size;
    return (pos < m_count[h]) ? pos : -1;
  endfunction

  function automatic int win_pos(int h);
    int size = half_size(h);
    if (size == 0) return 0;
    return (m_win_idx[h] - m_head[h] + size) % size;
  endfunction

  function automatic bit window_ok(int h, int pos, int off);
    if (!m_win_open[h]) return 1'b1;
    if (m_win_none[h]) return 1'b0;
    return (pos < win_pos(h)) || ((pos == win_pos(h)) && (off < m_win_off[h]));
  endfunction

  // Entry idx of hart h is discarded by a redirect of this cycle
  function automatic bit discarded(int h, int idx);
    int pos;
    if (!x_rd_valid[h]) return 1'b0;
    if (x_rd[h].all) return 1'b1;
    pos = held_pos(h, idx);
    return (pos < 0) || (pos > x_pos_k[h]);
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR cycle %0d: %s", n_cycles, what);
  endtask

  task automatic check_eq(string what, logic [CE_W-1:0] got, logic [CE_W-1:0] exp);
    checks++;
    if (got !== exp) fail($sformatf("%s got %0h expected %0h", what, got, exp));
  endtask

  // ===========================================================================
  // Expected redirect of this cycle
  // ===========================================================================
  function automatic void model_redirect(bit stats);
    int pd;
    int pe;
    bit ok_d;
    bit ok_e;
    bit exe_wins;
    x_acc_dec = 1'b0;
    x_acc_exe = 1'b0;
    x_rd_valid = '{default: 1'b0};
    pd = m_dec_q.valid ? held_pos(m_dec_q.hart, m_dec_q.idx) : -1;
    pe = m_exe_q.valid ? held_pos(m_exe_q.hart, m_exe_q.idx) : -1;
    ok_d = m_dec_q.valid && (pd >= 0) && window_ok(m_dec_q.hart, pd, m_dec_q.off);
    ok_e = m_exe_q.valid &&
        (m_exe_q.all || ((pe >= 0) && window_ok(m_exe_q.hart, pe, m_exe_q.off)));
    if (stats && m_dec_q.valid && !ok_d) begin
      if (pd < 0) n_not_held_drop++;
      else n_window_drop++;
    end
    if (stats && m_exe_q.valid && !ok_e) begin
      if (pe < 0) n_not_held_drop++;
      else n_window_drop++;
    end
    if (ok_d && ok_e && (m_dec_q.hart == m_exe_q.hart)) begin
      exe_wins  = m_exe_q.all || !((pd < pe) || ((pd == pe) && (m_dec_q.off < m_exe_q.off)));
      x_acc_dec = !exe_wins;
      x_acc_exe = exe_wins;
      if (stats) begin
        n_both_same_hart++;
        if (exe_wins) n_exe_wins++;
        else n_dec_wins++;
      end
    end else begin
      x_acc_dec = ok_d;
      x_acc_exe = ok_e;
    end
    if (x_acc_dec) begin
      x_rd_valid[m_dec_q.hart] = 1'b1;
      x_rd[m_dec_q.hart] = m_dec_q;
      x_pos_k[m_dec_q.hart] = pd;
    end
    if (x_acc_exe) begin
      x_rd_valid[m_exe_q.hart] = 1'b1;
      x_rd[m_exe_q.hart] = m_exe_q;
      x_pos_k[m_exe_q.hart] = pe;
    end
  endfunction

  // ===========================================================================
  // Expected retire of this cycle
  // ===========================================================================
  // Lane 1 retires only as the SECOND of the FIRST that retires on lane 0
  task automatic model_retire();
    int h = m_ret_q.hart;
    x_rt_ok = '{default: 1'b0};
    x_rt_n  = 0;
    if (m_ret_q.valid == 2'b00) return;
    for (int l = 0; l < 2; l++) begin
      if (m_ret_q.valid[l] && x_rd_valid[h] && !x_rd[h].all && (x_rd[h].idx == m_ret_q.idx[l*6+:6]))
        fail($sformatf("testbench sent a retire of entry %0d with its redirect", m_ret_q.idx[l*6+:6]
             ));
    end
    x_rt_ok[0] = m_ret_q.valid[0] && (m_count[h] != 0) && (m_ret_q.idx[5:0] == m_head[h]);
    x_rt_ok[1] = m_ret_q.valid[1] && x_rt_ok[0] && (m_count[h] > 1) &&
        (m_ret_q.idx[11:6] == idx_at(h, 1)) && (m_role[m_head[h]] == AKB_ROLE_FIRST);
    if (m_ret_q.valid[0] && !x_rt_ok[0])
      fail($sformatf("testbench sent a retire of entry %0d off the head", m_ret_q.idx[5:0]));
    if (m_ret_q.valid[1] && !x_rt_ok[1])
      fail($sformatf(
           "testbench sent a lane 1 retire of entry %0d that is no SECOND", m_ret_q.idx[11:6]));
    x_rt_n = x_rt_ok[0] + x_rt_ok[1];
    if (x_rt_ok[0] && m_cor_valid[h] && (m_cor_idx[h] == m_head[h])) n_after_rd[h][m_cor_exe[h]]++;
    if (x_rt_ok[0] && x_rd_valid[!h]) begin
      if (x_rd[!h].all) n_all_other_rt++;
      else n_rt_other_rd++;
    end
  endtask

  // Retired lanes of hart h in this cycle
  function automatic int rt_n(int h);
    return (m_ret_q.hart == h) ? x_rt_n : 0;
  endfunction

  // ===========================================================================
  // Expected fetch acceptance of this cycle
  // ===========================================================================
  task automatic model_fetch();
    for (int l = 0; l < 2; l++) x_live[l] = m_req_valid[l] && !discarded(m_req_hart, m_req_idx[l]);
    x_acc[0] = x_live[0] && !fetch_stall_i[0];
    x_acc[1] = x_live[1] && x_acc[0] && !fetch_stall_i[1];
  endtask

  // ===========================================================================
  // Output checks
  // ===========================================================================
  // Free count announced for the next cycle, picked by the commit valids
  // as the pipe picks its credit
  logic [11:0] free_n_q;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      ftq_free_n[h*6+:6] = ftq_free_cmt_n[(h*3+(pipe_cmt_valid[1] ? 2 : pipe_cmt_valid[0] ? 1 : 0))*6+:6];
    end
  end
  bit          free_n_seen = 1'b0;

  always @(posedge clk) begin
    free_n_q    <= ftq_free_n;
    free_n_seen <= rst_n;
  end

  task automatic check_outputs();
    int h;
    int idx;
    int pos;
    logic [46:0] ipc;
    logic [1:0] op;
    int ck_idx;
    bit ck_valid;

    // Queue state
    for (h = 0; h < 2; h++) begin
      check_eq($sformatf("free[%0d]", h), ftq_free[h*6+:6], half_size(h) - m_count[h]);
      check_eq($sformatf("head[%0d]", h), ftq_head_idx[h*6+:6],
               (h == 0 || m_two) ? m_head[h] : ftq_head_idx[h*6+:6]);
      if (h == 0 || m_two)
        check_eq($sformatf("tail[%0d]", h), ftq_tail_idx[h*6+:6], idx_at(h, m_count[h]));
    end
    if (free_n_seen) check_eq("free_n", ftq_free, free_n_q);
    check_eq("empty", ftq_empty, (m_count[0] == 0) && (m_count[1] == 0));
    begin
      bit nb = 1'b0;
      for (h = 0; h < 2; h++)
      for (pos = 0; pos < m_count[h]; pos++) if (!m_ce[idx_at(h, pos)][AKB_CE_BLANK_BIT]) nb = 1'b1;
      check_eq("nonblank", ftq_nonblank, nb);
    end

    // Redirects
    if (x_acc_dec) n_acc_dec++;
    if (x_acc_exe) n_acc_exe++;
    for (h = 0; h < 2; h++) begin
      bit bdisc = 1'b0;
      check_eq($sformatf("rd_valid[%0d]", h), ftq_rd_valid_rd[h], x_rd_valid[h]);
      check_eq($sformatf("rd_exe[%0d]", h), ftq_rd_exe_rd[h], x_acc_exe && (m_exe_q.hart == h));
      if (x_rd_valid[h] && x_rd[h].all && m_count[h] > rt_n(h))
        bdisc = (m_role[idx_at(h, rt_n(h))] == AKB_ROLE_SECOND);
      check_eq($sformatf("bdisc[%0d]", h), ftq_bdisc_rd[h], bdisc);
      if (bdisc) begin
        n_bdisc++;
        if (rt_n(h) != 0) n_bdisc_rt++;
      end
      if (!x_rd_valid[h] || ftq_rd_valid_rd[h] !== 1'b1) continue;
      check_eq($sformatf("rd_all[%0d]", h), ftq_rd_all_rd[h], x_rd[h].all);
      check_eq($sformatf("rd_next[%0d]", h), ftq_rd_next_pc_rd[h*47+:47], x_rd[h].next);
      if (x_rd[h].all) begin
        n_acc_all++;
        check_eq($sformatf("rd_type[%0d]", h), ftq_rd_type_rd[h*3+:3], AKB_RD_FLUSH_ALL);
        check_eq($sformatf("rd_op[%0d]", h), ftq_rd_ras_op_rd[h*2+:2], 2'd0);
        // Retires of this cycle go first
        if (rt_n(h) != 0) n_all_with_retire++;
        ck_valid = m_count[h] > rt_n(h);
        ck_idx   = idx_at(h, rt_n(h));
        check_eq($sformatf("rd_ckpt_valid[%0d]", h), ftq_rd_ckpt_valid_rd[h], ck_valid);
        if (ck_valid) begin
          check_eq($sformatf("rd_ras_ptr[%0d]", h), ftq_rd_ras_ptr_rd[h*5+:5],
                   m_ce[ck_idx][AKB_CE_RPTR_LSB+:5]);
          check_eq($sformatf("rd_ras_top[%0d]", h), ftq_rd_ras_top_rd[h*47+:47],
                   m_ce[ck_idx][AKB_CE_RTOP_LSB+:47]);
        end
        continue;
      end
      idx = x_rd[h].idx;
      if (m_role[idx] == AKB_ROLE_FIRST) n_rd_first++;
      if (m_role[idx] == AKB_ROLE_SECOND) n_rd_second++;
      check_eq($sformatf("rd_idx[%0d]", h), ftq_rd_idx_rd[h*6+:6], idx);
      check_eq($sformatf("rd_off[%0d]", h), ftq_rd_off_rd[h*4+:4], x_rd[h].off);
      check_eq($sformatf("rd_type[%0d]", h), ftq_rd_type_rd[h*3+:3], x_rd[h].btype);
      if (x_rd[h].branch)
        check_eq($sformatf("rd_taken[%0d]", h), ftq_rd_taken_rd[h], x_rd[h].taken);
      check_eq($sformatf("rd_ckpt_valid[%0d]", h), ftq_rd_ckpt_valid_rd[h], 1'b1);
      check_eq($sformatf("rd_ras_ptr[%0d]", h), ftq_rd_ras_ptr_rd[h*5+:5],
               m_ce[idx][AKB_CE_RPTR_LSB+:5]);
      check_eq($sformatf("rd_ras_top[%0d]", h), ftq_rd_ras_top_rd[h*47+:47],
               m_ce[idx][AKB_CE_RTOP_LSB+:47]);
      op = 2'd0;
      if (x_rd[h].branch && x_rd[h].taken &&
          (x_rd[h].btype == AKB_BR_CALL || x_rd[h].btype == AKB_BR_ICALL))
        op = 2'd1;
      if (x_rd[h].branch && x_rd[h].taken && x_rd[h].btype == AKB_BR_RET) op = 2'd2;
      check_eq($sformatf("rd_op[%0d]", h), ftq_rd_ras_op_rd[h*2+:2], op);
      if (op == 2'd1) begin
        n_push++;
        ipc = {m_ce[idx][AKB_CE_PC_LSB+4+:43], x_rd[h].off};
        check_eq($sformatf("rd_push[%0d]", h), ftq_rd_ras_push_rd[h*47+:47],
                 ipc + (x_rd[h].cmp ? 47'd1 : 47'd2));
      end
      if (op == 2'd2) n_pop++;
    end

    // Retire, both lanes, zero in a lane that does not retire
    check_eq("rt_valid", ftq_rt_valid, {x_rt_ok[1], x_rt_ok[0]});
    check_eq("rt_hart", ftq_rt_hart, x_rt_ok[0] && m_ret_q.hart);
    for (int l = 0; l < 2; l++) begin
      logic [CE_W-1:0] ce = '0;
      logic [9:0] disc = '0;
      logic [1:0] role = AKB_ROLE_ALONE;
      logic [3:0] outcome = '0;
      int rt_idx = 0;
      if (x_rt_ok[l]) begin
        rt_idx  = idx_at(m_ret_q.hart, l);
        ce      = m_ce[rt_idx];
        disc    = m_disc[rt_idx];
        role    = m_role[rt_idx];
        outcome = m_ret_q.outcome[l*4+:4];
      end
      check_eq($sformatf("rt_idx[%0d]", l), ftq_rt_idx[l*6+:6], rt_idx);
      check_eq($sformatf("rt_role[%0d]", l), ftq_rt_role[l*2+:2], role);
      check_eq($sformatf("rt_outcome[%0d]", l), ftq_rt_outcome[l*4+:4], outcome);
      check_eq($sformatf("rt_entry[%0d]", l), ftq_rt_entry[l*CE_W+:CE_W], ce);
      check_eq($sformatf("rt_next[%0d]", l), ftq_rt_next_pc[l*47+:47], ce[AKB_CE_NEXT_LSB+:47]);
      check_eq($sformatf("rt_disc[%0d]", l), {
               ftq_rt_disc_taken[l],
               ftq_rt_disc_cmp[l],
               ftq_rt_disc_type[l*3+:3],
               ftq_rt_disc_off[l*4+:4],
               ftq_rt_disc_valid[l]
               }, disc);
    end
    if (x_rt_ok[1]) n_rt_pair++;
    else if (x_rt_ok[0] && m_role[m_head[m_ret_q.hart]] == AKB_ROLE_FIRST) n_rt_first++;
    else if (x_rt_ok[0] && m_role[m_head[m_ret_q.hart]] == AKB_ROLE_SECOND) n_rt_second++;

    // Fetch request, every cycle against the request register of the model
    check_eq("fetch_valid", fetch_valid_o, {x_live[1], x_live[0]});
    for (int l = 0; l < 2; l++) begin
      logic [CE_W-1:0] ce = m_req_ce[l];
      if (!x_live[l] || fetch_valid_o[l] !== 1'b1) continue;
      if (!m_two && m_req_hart) fail("fetch of hart 1 in one-hart mode");
      check_eq("fetch_hart", fetch_hart_o, m_req_hart);
      check_eq($sformatf("fetch_idx[%0d]", l), fetch_ftq_idx_o[l*6+:6], m_req_idx[l]);
      check_eq($sformatf("fetch_role[%0d]", l), fetch_role_o[l*2+:2], m_req_role[l]);
      check_eq($sformatf("fetch_pc[%0d]", l), fetch_pc_o[l*48+:48], {ce[AKB_CE_PC_LSB+:47], 1'b0});
      check_eq($sformatf("fetch_end[%0d]", l), fetch_end_o[l*4+:4], ce[AKB_CE_END_LSB+:4]);
      check_eq($sformatf("fetch_cross[%0d]", l), fetch_cross_o[l], ce[AKB_CE_CROSS_BIT]);
      check_eq($sformatf("fetch_next[%0d]", l), fetch_next_pc_o[l*48+:48], {
               ce[AKB_CE_NEXT_LSB+:47], 1'b0});
      for (int s = 0; s < 2; s++) begin
        logic reach = ce[AKB_CE_SLOT_LSB+s*AKB_CS_W+AKB_CS_REACH_BIT];
        logic taken = ce[AKB_CE_SLOT_LSB+s*AKB_CS_W+AKB_CS_TAKEN_BIT];
        check_eq("fetch_slot_valid", fetch_slot_valid_o[2*l+s], reach);
        check_eq("fetch_slot_taken", fetch_slot_taken_o[2*l+s], reach & taken);
        check_eq("fetch_slot_off", fetch_slot_offset_o[8*l+4*s+:4],
                 ce[AKB_CE_SLOT_LSB+s*AKB_CS_W+AKB_CS_OFF_LSB+:4]);
      end
      if (x_acc[l]) begin
        if (held_pos(m_req_hart, m_req_idx[l]) != m_fetched[m_req_hart] + l)
          fail($sformatf("fetch lane %0d of entry %0d out of order", l, m_req_idx[l]));
      end
    end
    if (x_acc[0]) n_fetch++;
    if (x_acc[1]) n_fetch_both++;

    // Events
    check_eq("ev_dec", ftq_events[AKB_EV_DEC_REDIRECT], x_acc_dec);
    check_eq("ev_exe", ftq_events[AKB_EV_EXE_REDIRECT],
             x_acc_exe && !m_exe_q.all && m_exe_q.btype != AKB_RD_FLUSH);
    check_eq("ev_flush", ftq_events[AKB_EV_FLUSH],
             x_acc_exe && (m_exe_q.all || m_exe_q.btype == AKB_RD_FLUSH));
    check_eq("ev_fetch", ftq_events[AKB_EV_FETCH], x_acc[0]);
    check_eq("ev_retire", ftq_events[AKB_EV_RETIRE], x_rt_ok[0]);
    begin
      bit full = (m_count[0] == half_size(0)) || (m_two && m_count[1] == half_size(1));
      if (full) n_full++;
      check_eq("ev_full", ftq_events[AKB_EV_FTQ_FULL], full);
    end
    check_eq("ev_other",
             ftq_events & ~(26'd1 << AKB_EV_DEC_REDIRECT) &
             ~(26'd1 << AKB_EV_EXE_REDIRECT) & ~(26'd1 << AKB_EV_FLUSH) &
             ~(26'd1 << AKB_EV_FTQ_FULL) & ~(26'd1 << AKB_EV_FETCH) &
             ~(26'd1 << AKB_EV_RETIRE),
             26'd0);
  endtask

  // ===========================================================================
  // Model update at the clock edge
  // ===========================================================================
  task automatic correct_entry(int idx, redirect_t rd);
    bit at_off = 1'b0;
    for (int s = 0; s < 2; s++) begin
      int base = AKB_CE_SLOT_LSB + s * AKB_CS_W;
      bit present = m_ce[idx][base+AKB_CS_VALID_BIT];
      int off = m_ce[idx][base+AKB_CS_OFF_LSB+:4];
      if (present && off > rd.off) begin
        m_ce[idx][base+AKB_CS_REACH_BIT] = 1'b0;
        m_ce[idx][base+AKB_CS_TAKEN_BIT] = 1'b0;
      end else if (present && off == rd.off) begin
        at_off = 1'b1;
        m_ce[idx][base+AKB_CS_REACH_BIT] = rd.branch;
        m_ce[idx][base+AKB_CS_TAKEN_BIT] = rd.branch && rd.taken;
      end
    end
    if (rd.branch && !at_off) begin
      m_disc[idx] = {rd.taken, rd.cmp, rd.btype, rd.off, 1'b1};
      n_disc++;
    end else if (!(m_disc[idx][0] && m_disc[idx][4:1] < rd.off)) begin
      m_disc[idx] = '0;
    end
    m_ce[idx][AKB_CE_NEXT_LSB+:47] = rd.next;
    if (m_role[idx] == AKB_ROLE_FIRST) m_role[idx] = AKB_ROLE_ALONE;
  endtask

  // Commit lanes of hart h in this cycle
  function automatic int cmt_n(int h);
    if (pipe_cmt_valid[0] !== 1'b1 || pipe_cmt_hart != h) return 0;
    return pipe_cmt_valid[1] ? 2 : 1;
  endfunction

  // Entry j of hart h's unloaded sequence: stored, or a commit lane
  task automatic unloaded(int h, int j, output int idx, output logic [1:0] role,
                          output logic [CE_W-1:0] ce);
    int pos = m_loaded[h] + j;
    idx = idx_at(h, pos);
    if (pos < m_count[h]) begin
      role = m_role[idx];
      ce   = m_ce[idx];
    end else begin
      role = pipe_cmt_role[(pos-m_count[h])*2+:2];
      ce   = pipe_cmt_entry[(pos-m_count[h])*CE_W+:CE_W] & ~(CE_L0_MASK);
    end
  endtask

  // Next request register, from the state before this cycle's updates
  task automatic fetch_next(output int load[2]);
    bit av0[2];
    bit av1[2];
    int p;
    int hh = m_req_hart;
    load = '{0, 0};
    for (int h = 0; h < 2; h++) begin
      bit pend_rd = (m_dec_q.valid && m_dec_q.hart == h) || (m_exe_q.valid && m_exe_q.hart == h);
      bit on = !pend_rd && (h == 0 || m_two);
      int avail = m_count[h] - m_loaded[h] + cmt_n(h);
      av0[h] = on && (avail >= 1);
      av1[h] = on && (avail >= 2);
    end
    if (x_live[0] && !x_acc[0]) begin
      // Lane 0 stays, an empty lane 1 is filled
      m_req_valid[1] = x_live[1];
      if (!x_live[1] && av0[hh]) begin
        m_req_valid[1] = 1'b1;
        unloaded(hh, 0, m_req_idx[1], m_req_role[1], m_req_ce[1]);
        load[hh] = 1;
        n_fetch_fill++;
      end
    end else if (x_acc[0] && x_live[1] && !x_acc[1]) begin
      // Lane 1 moves to lane 0
      m_req_idx[0]   = m_req_idx[1];
      m_req_role[0]  = m_req_role[1];
      m_req_ce[0]    = m_req_ce[1];
      m_req_valid[1] = av0[hh];
      if (av0[hh]) begin
        unloaded(hh, 0, m_req_idx[1], m_req_role[1], m_req_ce[1]);
        load[hh] = 1;
      end
      n_fetch_carry++;
    end else begin
      p = (av0[0] && av0[1]) ? !m_last_hart : av0[1];
      m_req_valid[0] = av0[p];
      m_req_valid[1] = av0[p] && av1[p];
      if (av0[p]) begin
        m_req_hart  = p;
        m_last_hart = p;
        unloaded(p, 0, m_req_idx[0], m_req_role[0], m_req_ce[0]);
        load[p] = 1;
        if (av1[p]) begin
          unloaded(p, 1, m_req_idx[1], m_req_role[1], m_req_ce[1]);
          load[p] = 2;
        end
      end
    end
  endtask

  task automatic model_update();
    int h;
    int k_pos;
    int load[2];
    int fetch_hart = m_req_hart;

    fetch_next(load);

    // Retire first, then the redirect
    if (m_ret_q.valid != 2'b00) begin
      h = m_ret_q.hart;
      m_sent_rt[h] -= m_ret_q.valid[0] + m_ret_q.valid[1];
      for (int l = 0; l < x_rt_n; l++) begin
        n_retire++;
        if (m_win_idx[h] == m_head[h]) m_win_none[h] = 1'b1;
        m_head[h] = idx_at(h, 1);
        m_count[h]--;
        m_loaded[h]--;
        m_fetched[h]--;
      end
    end

    // Fetch accepted in this cycle
    if (x_acc[0]) begin
      m_fetched[fetch_hart] += x_acc[1] ? 2 : 1;
      if (!x_rd_valid[fetch_hart]) m_win_open[fetch_hart] = 1'b0;
    end

    for (h = 0; h < 2; h++) begin
      m_cor_valid[h] = x_rd_valid[h] && !x_rd[h].all;
      m_cor_idx[h]   = x_rd[h].idx;
      m_cor_exe[h]   = x_acc_exe && (m_exe_q.hart == h);
      if (!x_rd_valid[h]) begin
        m_loaded[h] += load[h];
        continue;
      end
      if (load[h] != 0) fail("model loaded a request in the cycle of a redirect");
      m_win_open[h] = 1'b1;
      if (x_rd[h].all) begin
        m_win_none[h] = 1'b1;
        m_count[h] = 0;
        m_loaded[h] = 0;
        m_fetched[h] = 0;
      end else begin
        // Positions were taken before the retire of this cycle
        k_pos = x_pos_k[h] - rt_n(h);
        m_win_none[h] = 1'b0;
        m_win_idx[h] = x_rd[h].idx;
        m_win_off[h] = x_rd[h].off;
        m_count[h] = k_pos + 1;
        if (m_loaded[h] > k_pos + 1) m_loaded[h] = k_pos + 1;
        if (m_fetched[h] > k_pos + 1) m_fetched[h] = k_pos + 1;
        correct_entry(x_rd[h].idx, x_rd[h]);
      end
    end

    // Commit
    if (pipe_cmt_valid[0]) begin
      h = pipe_cmt_hart;
      if (x_rd_valid[h]) fail("testbench committed in the cycle of a redirect");
      if (pipe_cmt_valid[1]) n_cmt_pair++;
      for (int l = 0; l < cmt_n(h); l++) begin
        int idx = idx_at(h, m_count[h]);
        m_ce[idx]   = pipe_cmt_entry[l*CE_W+:CE_W] & ~(CE_L0_MASK);
        m_disc[idx] = '0;
        m_role[idx] = pipe_cmt_role[l*2+:2];
        m_count[h]++;
      end
    end

    // Port registers
    m_dec_q = '0;
    m_exe_q = '0;
    m_ret_q = '0;
    if (ctl_ready) begin
      if (dec_valid_i) begin
        m_dec_q.valid = 1'b1;
        m_dec_q.hart = dec_hart_i;
        m_dec_q.idx = dec_ftq_idx_i;
        m_dec_q.off = dec_offset_i;
        m_dec_q.all = 1'b0;
        m_dec_q.branch = (dec_kind_i == AKB_DEC_JUMP);
        m_dec_q.taken = (dec_kind_i == AKB_DEC_JUMP);
        m_dec_q.btype  = (dec_kind_i == AKB_DEC_JUMP) ? (dec_call_i ? AKB_BR_CALL : AKB_BR_JUMP) :
                                                        AKB_RD_FLUSH;
        m_dec_q.cmp = dec_compressed_i;
        m_dec_q.next = dec_next_pc_i[47:1];
      end
      if (exe_valid_i) begin
        m_exe_q.valid  = 1'b1;
        m_exe_q.hart   = exe_hart_i;
        m_exe_q.idx    = exe_ftq_idx_i;
        m_exe_q.off    = exe_offset_i;
        m_exe_q.all    = (exe_type_i == AKB_RD_FLUSH_ALL);
        m_exe_q.branch = (exe_type_i != AKB_RD_FLUSH_ALL) && (exe_type_i != AKB_RD_FLUSH);
        m_exe_q.taken  = exe_taken_i;
        m_exe_q.btype  = exe_type_i;
        m_exe_q.cmp    = exe_compressed_i;
        m_exe_q.next   = exe_next_pc_i[47:1];
      end
      if (ret_valid_i[0]) begin
        m_ret_q = '{
            valid: ret_valid_i,
            hart: ret_hart_i,
            idx: ret_ftq_idx_i,
            outcome: ret_outcome_i
        };
      end
    end

    // Hart mode, applied only with the queue empty
    if (ctl_two_hart != m_two) begin
      if (m_count[0] != 0 || m_count[1] != 0)
        fail("testbench changed the hart mode with entries held");
      m_two = ctl_two_hart;
      m_head[0] = 0;
      m_head[1] = HALF;
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  bit run_traffic;
  bit want_two;
  bit allow_commit;
  bit allow_redirect;
  int stall_pct;

  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  function automatic logic [CE_W-1:0] random_entry();
    logic [CE_W-1:0] ce;
    for (int w = 0; w < CE_W; w += 32) ce[w+:32] = $urandom();
    ce[AKB_CE_BLANK_BIT] = chance(15);
    return ce;
  endfunction

  // Commit n blocks to hart h, a pair when n is 2
  task automatic drive_commit(int h, int n);
    pipe_cmt_valid = (n == 2) ? 2'b11 : 2'b01;
    pipe_cmt_hart = h;
    pipe_cmt_role = (n == 2) ? {AKB_ROLE_SECOND, AKB_ROLE_FIRST} : {AKB_ROLE_ALONE, AKB_ROLE_ALONE};
    pipe_cmt_entry = {random_entry(), random_entry()};
  endtask

  // A redirect in flight keeps the entry at position pos when it is no
  // flush-all and names that entry or a younger one, or is dropped.
  function automatic bit retire_safe(int h, redirect_t rd, int pos);
    int k;
    if (!rd.valid || rd.hart != h) return 1'b1;
    if (rd.all) return 1'b0;
    k = held_pos(h, rd.idx);
    return (k < 0) || (k >= pos);
  endfunction

  function automatic bit can_retire(int h, int pos);
    return ctl_ready && (pos < m_fetched[h]) && retire_safe(h, m_dec_q, pos) &&
        retire_safe(h, m_exe_q, pos);
  endfunction

  // The next entry to retire and its SECOND when it is a FIRST. A redirect in
  // flight at the FIRST would turn it ALONE, which retire_safe rules out by
  // asking the redirect to name the SECOND or a younger entry.
  function automatic bit can_retire_pair(int h);
    int pos = m_sent_rt[h];
    return can_retire(h, pos + 1) && (m_role[idx_at(h, pos)] == AKB_ROLE_FIRST);
  endfunction

  task automatic send_retire(int h, bit pair);
    ret_valid_i = pair ? 2'b11 : 2'b01;
    ret_hart_i = h;
    ret_ftq_idx_i = {6'(pair ? idx_at(h, m_sent_rt[h] + 1) : 0), 6'(idx_at(h, m_sent_rt[h]))};
    ret_outcome_i = {4'(pair ? $urandom_range(15) : 0), 4'($urandom_range(15))};
    m_sent_rt[h] += pair ? 2 : 1;
  endtask

  task automatic clear_inputs();
    dec_valid_i = 1'b0;
    exe_valid_i = 1'b0;
    ret_valid_i = 2'b00;
    pipe_cmt_valid = 2'b00;
  endtask

  // A redirect picks a fetched entry after every retire sent in this cycle
  // and at or after the last one in flight, so retires sent by the testbench
  // always name the head when processed and never meet their own redirect.
  task automatic drive_inputs();
    int h;
    int lo;
    int pos;
    int act;
    bit quiet_rt[2];
    ctl_two_hart = want_two;
    clear_inputs();
    fetch_stall_i = {chance(30), chance(stall_pct)};
    if (!run_traffic) return;

    act = m_two ? 2 : 1;
    quiet_rt[0] = (m_sent_rt[0] == 0);
    quiet_rt[1] = (m_sent_rt[1] == 0);

    // Retire of the next fetched entry, with its SECOND or without
    h = $urandom_range(act - 1);
    if (chance(45) && can_retire(h, m_sent_rt[h])) send_retire(h, can_retire_pair(h) && chance(60));

    // Redirects
    // A flush-all goes out only with no retire of its hart in flight, or with
    // one sent in the same cycle, which is applied first.
    if (allow_redirect && chance(25)) begin
      h = $urandom_range(act - 1);
      lo = first_redirect_pos(h);
      dec_hart_i = h;
      dec_offset_i = $urandom_range(15);
      dec_kind_i = $urandom_range(1);
      dec_next_pc_i = {$urandom(), $urandom_range(65535), 1'b0};
      dec_call_i = $urandom_range(1);
      dec_compressed_i = $urandom_range(1);
      if (chance(8)) begin
        dec_ftq_idx_i = $urandom_range(63);
        dec_valid_i   = never_held(h, dec_ftq_idx_i);
      end else if (m_fetched[h] > lo) begin
        pos = $urandom_range(m_fetched[h] - 1, lo);
        dec_ftq_idx_i = idx_at(h, pos);
        dec_valid_i = 1'b1;
      end
    end
    if (allow_redirect && chance(dec_valid_i ? 50 : 25)) begin
      h = (dec_valid_i && chance(70)) ? dec_hart_i : $urandom_range(act - 1);
      lo = first_redirect_pos(h);
      exe_hart_i = h;
      exe_offset_i = $urandom_range(15);
      exe_taken_i = $urandom_range(1);
      exe_type_i = $urandom_range(6);
      exe_next_pc_i = {$urandom(), $urandom_range(65535), 1'b0};
      exe_compressed_i = $urandom_range(1);
      if (chance(8) && quiet_rt[h]) begin
        exe_type_i = AKB_RD_FLUSH_ALL;
        exe_ftq_idx_i = $urandom_range(63);
        exe_valid_i = 1'b1;
      end else if (chance(8)) begin
        exe_ftq_idx_i = $urandom_range(63);
        exe_valid_i   = never_held(h, exe_ftq_idx_i);
      end else if (m_fetched[h] > lo) begin
        // Often the entry of the decode redirect, to exercise the tie rules
        if (dec_valid_i && dec_hart_i == h && chance(50)) exe_ftq_idx_i = dec_ftq_idx_i;
        else exe_ftq_idx_i = idx_at(h, $urandom_range(m_fetched[h] - 1, lo));
        if (held_pos(h, exe_ftq_idx_i) >= lo) exe_valid_i = 1'b1;
        if (dec_valid_i && dec_hart_i == h && exe_ftq_idx_i == dec_ftq_idx_i && chance(30))
          exe_offset_i = dec_offset_i;
      end
    end

    // Commit of one block or a pair, never into the cycle of a redirect of
    // the same hart
    if (allow_commit && chance(60)) begin
      int room;
      h = $urandom_range(act - 1);
      room = half_size(h) - m_count[h];
      if (room > 0 && !x_next_redirect(h)) drive_commit(h, (room > 1 && chance(55)) ? 2 : 1);
    end
  endtask

  // Oldest position a redirect may name, past a retire of this cycle
  function automatic int first_redirect_pos(int h);
    if (ret_valid_i[0] && ret_hart_i == h) return m_sent_rt[h];
    return (m_sent_rt[h] > 0) ? m_sent_rt[h] - 1 : 0;
  endfunction

  // An index that is not held now and that no commit of this cycle can fill
  function automatic bit never_held(int h, int idx);
    if (held_pos(h, idx) >= 0) return 1'b0;
    for (int l = 0; l < 2; l++)
    if (half_size(h) != 0 && m_count[h] + l < half_size(h) && idx == idx_at(h, m_count[h] + l))
      return 1'b0;
    return 1'b1;
  endfunction

  // Whether a redirect of hart h is taken in the coming cycle
  function automatic bit x_next_redirect(int h);
    model_redirect(1'b0);
    return x_rd_valid[h];
  endfunction

  // ===========================================================================
  // Cycle loop
  // ===========================================================================
  // The model and checks run in one process at the falling edge, so that
  // their code is compiled once however many tasks step the clock.
  bit   in_step = 1'b0;
  event step_done;

  initial begin
    forever begin
      @(negedge clk);
      if (in_step) begin
        n_cycles++;
        model_redirect(1'b1);
        model_retire();
        model_fetch();
        check_outputs();
        model_update();
        ->step_done;
      end
    end
  end

  task automatic step();
    in_step = 1'b1;
    @(step_done);
    in_step = 1'b0;
  endtask

  // The inputs are drawn in one process too, for the same reason
  event drive_start;
  event drive_done;

  initial begin
    forever begin
      @(drive_start);
      drive_inputs();
      ->drive_done;
    end
  end

  task automatic cycle();
    @(posedge clk);
    #1;
    ->drive_start;
    @(drive_done);
    step();
  endtask

  task automatic begin_cycle();
    @(posedge clk);
    #1;
    clear_inputs();
    fetch_stall_i = 2'b00;
  endtask

  task automatic flush_all(int h);
    begin_cycle();
    exe_valid_i = 1'b1;
    exe_hart_i = h;
    exe_type_i = AKB_RD_FLUSH_ALL;
    exe_ftq_idx_i = 6'd0;
    exe_next_pc_i = 48'h1000;
    step();
  endtask

  task automatic empty_queue();
    run_traffic = 1'b0;
    repeat (8) cycle();
    while (m_ret_q.valid != 2'b00) cycle();
    flush_all(0);
    flush_all(1);
    repeat (2) cycle();
    if (m_sent_rt[0] != 0 || m_sent_rt[1] != 0) fail("retires still in flight after the flush");
  endtask

  task automatic run_phase(bit two, int cycles);
    // Empty both halves with flush-alls before the mode changes
    empty_queue();
    want_two = two;
    repeat (2) cycle();
    run_traffic = 1'b1;
    allow_commit = 1'b1;
    allow_redirect = 1'b1;
    for (int c = 0; c < cycles; c++) begin
      // Bursts of stall fill the queue, bursts without drain it
      stall_pct = ((c / 500) % 3 == 0) ? 90 : ((c / 500) % 3 == 1) ? 10 : 40;
      cycle();
    end
  endtask

  // ===========================================================================
  // Directed cases
  // ===========================================================================
  task automatic send_decode(int h, int idx);
    dec_valid_i = 1'b1;
    dec_hart_i = h;
    dec_ftq_idx_i = idx;
    dec_offset_i = $urandom_range(15);
    dec_kind_i = $urandom_range(1);
    dec_next_pc_i = {$urandom(), $urandom_range(65535), 1'b0};
    dec_call_i = $urandom_range(1);
    dec_compressed_i = $urandom_range(1);
  endtask

  task automatic send_execute(int h, int idx, bit all);
    exe_valid_i = 1'b1;
    exe_hart_i = h;
    exe_ftq_idx_i = idx;
    exe_offset_i = $urandom_range(15);
    exe_taken_i = $urandom_range(1);
    exe_type_i = all ? AKB_RD_FLUSH_ALL : $urandom_range(6);
    exe_next_pc_i = {$urandom(), $urandom_range(65535), 1'b0};
    exe_compressed_i = $urandom_range(1);
  endtask

  // Commit n entries to each active hart, in pairs where they fit, and let
  // fetch take every one
  task automatic fill(int n);
    bit busy;
    do begin
      begin_cycle();
      busy = 1'b0;
      for (int h = 0; h < (m_two ? 2 : 1); h++) begin
        if (m_count[h] < n && !pipe_cmt_valid[0] && !x_next_redirect(h))
          drive_commit(h, (n - m_count[h] > 1) ? 2 : 1);
        busy |= (m_count[h] < n) || (m_fetched[h] < m_count[h]);
      end
      step();
    end while (busy);
  endtask

  task automatic expect_more(string what, int was, int now);
    checks++;
    if (now <= was) fail($sformatf("directed case did not reach %s", what));
  endtask

  // Redirect of entry pos of hart h, then its retire in the next cycle. At
  // pos 1, the SECOND of a pair, its FIRST retires alone beside the redirect.
  task automatic case_after_redirect(int h, bit exe, int pos);
    int idx;
    int was = n_after_rd[h][exe];
    empty_queue();
    fill((HALF < 4) ? HALF : 4);
    idx = idx_at(h, pos);
    begin_cycle();
    if (pos > 0) send_retire(h, 1'b0);
    if (exe) send_execute(h, idx, 1'b0);
    else send_decode(h, idx);
    step();
    begin_cycle();
    send_retire(h, 1'b0);
    if (ret_ftq_idx_i[5:0] != idx) fail("directed retire names another entry");
    step();
    begin_cycle();
    step();
    expect_more($sformatf(
                "a retire after the %s redirect of hart %0d at position %0d",
                exe ? "execute" : "decode",
                h,
                pos
                ), was, n_after_rd[h][exe]);
  endtask

  // A FIRST retires alone, then a flush-all discards its SECOND, either in a
  // later cycle or beside the retire
  task automatic case_second_discard(int h, bit beside);
    int was = n_bdisc;
    int was_rt = n_bdisc_rt;
    empty_queue();
    fill((HALF < 4) ? HALF : 4);
    begin_cycle();
    send_retire(h, 1'b0);
    if (beside) send_execute(h, 0, 1'b1);
    step();
    begin_cycle();
    if (!beside) send_execute(h, 0, 1'b1);
    step();
    begin_cycle();
    step();
    expect_more($sformatf("a flush-all of hart %0d discarding a SECOND after its FIRST", h), was,
                n_bdisc);
    if (beside) expect_more("a SECOND discarded beside its FIRST's retire", was_rt, n_bdisc_rt);
  endtask

  // Flush-all of hart h while the other hart retires its head, with a
  // redirect of the other hart's next entry, which retires in the next cycle
  task automatic case_flush_all_other(int h);
    int g = 1 - h;
    int was_all = n_all_other_rt;
    int was_after = n_after_rd[g][0];
    empty_queue();
    fill((HALF < 4) ? HALF : 4);
    begin_cycle();
    send_execute(h, 0, 1'b1);
    send_retire(g, 1'b0);
    send_decode(g, idx_at(g, 1));
    step();
    begin_cycle();
    send_retire(g, 1'b0);
    step();
    begin_cycle();
    step();
    expect_more($sformatf("a flush-all of hart %0d beside a retire of hart %0d", h, g), was_all,
                n_all_other_rt);
    expect_more($sformatf("a retire of hart %0d after its redirect", g), was_after,
                n_after_rd[g][0]);
  endtask

  // Retires of both harts in alternate cycles, each beside a redirect of the
  // other hart that names an entry at most as young as its last one
  task automatic case_back_to_back();
    int size = (HALF < 8) ? HALF : 8;
    int entry[2][8];
    int sent[2] = '{0, 0};
    int was = n_rt_other_rd;
    empty_queue();
    fill(size);
    for (int h = 0; h < 2; h++) for (int p = 0; p < size; p++) entry[h][p] = idx_at(h, p);
    for (int i = 0; i < 2 * size; i++) begin
      int h = i % 2;
      int g = 1 - h;
      int j = i / 2;
      int p = size - 1 - j;
      begin_cycle();
      if (can_retire(h, m_sent_rt[h])) begin
        send_retire(h, 1'b0);
        sent[h]++;
      end
      if (p < sent[g]) p = sent[g];
      if (p < size) begin
        if (j % 2 == 0) send_decode(g, entry[g][p]);
        else send_execute(g, entry[g][p], 1'b0);
      end
      step();
    end
    begin_cycle();
    step();
    expect_more("retires beside redirects of the other hart", was, n_rt_other_rd);
  endtask

  task automatic directed_phase();
    run_phase(1'b1, 0);
    for (int h = 0; h < 2; h++) begin
      for (int exe = 0; exe < 2; exe++) begin
        case_after_redirect(h, exe[0], 0);
        case_after_redirect(h, exe[0], 1);
      end
      case_second_discard(h, 1'b0);
      case_second_discard(h, 1'b1);
    end
    case_flush_all_other(0);
    case_flush_all_other(1);
    case_back_to_back();
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    n_cycles = 0;
    m_two = 1'b0;
    m_head = '{0, HALF};
    m_count = '{0, 0};
    m_loaded = '{0, 0};
    m_fetched = '{0, 0};
    m_win_open = '{0, 0};
    m_win_none = '{0, 0};
    m_win_idx = '{0, 0};
    m_win_off = '{0, 0};
    m_sent_rt = '{0, 0};
    m_req_valid = '{0, 0};
    m_req_hart = 1'b0;
    m_last_hart = 1'b1;
    m_dec_q = '0;
    m_exe_q = '0;
    m_ret_q = '0;
    for (int e = 0; e < 64; e++) m_role[e] = AKB_ROLE_ALONE;
    run_traffic = 1'b0;
    want_two = 1'b0;
    allow_commit = 1'b0;
    allow_redirect = 1'b0;
    stall_pct = 20;

    rst_n = 1'b0;
    ctl_ready = 1'b0;
    ctl_two_hart = 1'b0;
    fetch_stall_i = 2'b00;
    dec_valid_i = 1'b0;
    exe_valid_i = 1'b0;
    ret_valid_i = 2'b00;
    pipe_cmt_valid = 2'b00;
    pipe_cmt_hart = 1'b0;
    pipe_cmt_role = '0;
    pipe_cmt_entry = '0;
    {dec_hart_i, dec_ftq_idx_i, dec_offset_i, dec_kind_i, dec_next_pc_i, dec_call_i,
     dec_compressed_i} = '0;
    {exe_hart_i, exe_ftq_idx_i, exe_offset_i, exe_taken_i, exe_next_pc_i, exe_type_i,
     exe_compressed_i} = '0;
    {ret_hart_i, ret_ftq_idx_i, ret_outcome_i} = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // Redirects and retires before ready are ignored
    @(posedge clk);
    #1;
    exe_valid_i = 1'b1;
    exe_type_i  = AKB_RD_FLUSH_ALL;
    ret_valid_i = 2'b01;
    step();
    exe_valid_i = 1'b0;
    ret_valid_i = 2'b00;
    ctl_ready   = 1'b1;
    cycle();

    run_phase(1'b0, PHASE_CYCLES);
    run_phase(1'b1, PHASE_CYCLES);
    directed_phase();
    run_phase(1'b0, PHASE_CYCLES / 2);

    $display("cycles %0d checks %0d", n_cycles, checks);
    $display("taken: dec %0d exe %0d flush-all %0d; same-hart pairs %0d (dec won %0d, exe won %0d)",
             n_acc_dec, n_acc_exe, n_acc_all, n_both_same_hart, n_dec_wins, n_exe_wins);
    $display("dropped: window %0d not held %0d; retires %0d; flush-all with retire %0d",
             n_window_drop, n_not_held_drop, n_retire, n_all_with_retire);
    $display("retire after redirect: hart 0 dec %0d exe %0d, hart 1 dec %0d exe %0d",
             n_after_rd[0][0], n_after_rd[0][1], n_after_rd[1][0], n_after_rd[1][1]);
    $display("retire beside the other hart's flush-all %0d, redirect %0d", n_all_other_rt,
             n_rt_other_rd);
    $display("pair commits %0d; retires: pairs %0d, FIRST alone %0d, SECOND alone %0d", n_cmt_pair,
             n_rt_pair, n_rt_first, n_rt_second);
    $display("redirects at a FIRST %0d, at a SECOND %0d; SECOND discards %0d (beside retire %0d)",
             n_rd_first, n_rd_second, n_bdisc, n_bdisc_rt);
    $display("fetches %0d (both lanes %0d, carried %0d, filled %0d)", n_fetch, n_fetch_both,
             n_fetch_carry, n_fetch_fill);
    $display("full cycles %0d; discovered %0d; push %0d pop %0d", n_full, n_disc, n_push, n_pop);

    // Every arbitration, pair and fetch case must have been reached
    if (n_dec_wins == 0 || n_exe_wins == 0) fail("an arbitration winner was never seen");
    if (n_window_drop == 0 || n_not_held_drop == 0) fail("a drop rule was never exercised");
    if (n_all_with_retire == 0) fail("no flush-all met a retire");
    if (n_full == 0) fail("the queue never filled");
    if (n_push == 0 || n_pop == 0) fail("no return-stack operation was corrected");
    if (n_cmt_pair == 0 || n_rt_pair == 0 || n_rt_first == 0 || n_rt_second == 0)
      fail("a pair or split retire was never seen");
    if (n_rd_first == 0 || n_rd_second == 0) fail("no redirect at a FIRST or at a SECOND");
    if (n_bdisc == 0 || n_bdisc_rt == 0) fail("no SECOND was discarded after its FIRST retired");
    if (n_fetch_both == 0 || n_fetch_carry == 0 || n_fetch_fill == 0)
      fail("a two-lane fetch case was never seen");

    $display("test-ftq depth %0d seed %0d: %0d passed, %0d failed", FTQ_DEPTH, seed,
             (errors == 0) ? 1 : 0, (errors == 0) ? 0 : 1);
    $finish;
  end

endmodule
