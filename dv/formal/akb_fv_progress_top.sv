// =============================================================================
// akb_fv_progress_top.sv
// Restart block within the repair limit
// =============================================================================

module akb_fv_progress_top #(
    parameter int RS_DEPTH      = 4,
    parameter int SNAP_INTERVAL = 8,
    parameter bit TWO_HART      = 1'b0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        ctl_sweep,
    input logic        ctl_drain,
    input logic        ctl_hart_hold,
    input logic [11:0] ftq_free_n,
    input logic [ 1:0] ftq_rd_valid_rd,
    input logic [ 1:0] ftq_rd_all_rd,
    input logic [ 1:0] ftq_rd_exe_rd,
    input logic [11:0] ftq_rd_idx_rd,
    input logic [93:0] ftq_rd_next_pc_rd,
    input logic [11:0] ftq_head_idx,
    input logic [ 1:0] ftq_rt_valid,
    input logic        ftq_rt_hart,
    input logic [11:0] ftq_rt_idx,
    input logic        trn_level_high,
    input logic [ 1:0] l0_hit_p0,
    input logic [93:0] l0_next_pc_p0,
    input logic [ 1:0] l0_an_valid_p0,
    input logic [93:0] l0_an_pc_p0,
    input logic        l0_a_leave_p0,
    input logic [ 1:0] pipe_early_p1_d,
    input logic        pipe_hart_p1,
    input logic [ 1:0] pipe_early_p2_d,
    input logic        pipe_hart_p2,
    input logic [ 1:0] pipe_early_p3_d,
    input logic        pipe_hart_p3,
    input logic        pipe_p1_override,
    input logic        pipe_p1_disc_b,
    input logic [46:0] pipe_next_pc_p1,
    input logic        pipe_p3_override,
    input logic [46:0] pipe_next_pc_p3,
    input logic [ 1:0] pipe_park_valid,
    input logic [ 1:0] pipe_park_ready
);

  // The port is one cycle ahead of the accepted redirect, and the limit of
  // the specification counts from the port
  localparam int REPAIR_LIMIT = 6;

  logic [1:0] hist_repairing;
  logic [1:0] pipe_valid_p0;
  logic       pipe_hart_p0;
  logic [1:0] pipe_first_p0;
  logic [1:0] pipe_eligible_p0;

  // ==========================================================================
  // Units
  // ==========================================================================

  akb_pipe_select u_select (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_two_hart      (TWO_HART),
      .ctl_sweep         (ctl_sweep),
      .ctl_drain         (ctl_drain),
      .ctl_hart_hold     (ctl_hart_hold),
      .ftq_free_cmt_n    ({{3{ftq_free_n[11:6]}}, {3{ftq_free_n[5:0]}}}),
      .ftq_rd_valid_rd   (ftq_rd_valid_rd),
      .ftq_rd_next_pc_rd (ftq_rd_next_pc_rd),
      .ftq_rd_exe_rd     (ftq_rd_exe_rd),
      .hist_repairing    (hist_repairing),
      .trn_level_high    (trn_level_high),
      .l0_hit_p0         (l0_hit_p0),
      .l0_next_pc_p0     (l0_next_pc_p0),
      .l0_an_valid_p0    (l0_an_valid_p0),
      .l0_an_pc_p0       (l0_an_pc_p0),
      .l0_a_leave_p0     (l0_a_leave_p0),
      .pipe_early_p1_d   (pipe_early_p1_d),
      .pipe_hart_p1      (pipe_hart_p1),
      .pipe_early_p2_d   (pipe_early_p2_d),
      .pipe_hart_p2      (pipe_hart_p2),
      .pipe_early_p3_d   (pipe_early_p3_d),
      .pipe_hart_p3      (pipe_hart_p3),
      .pipe_p1_override  (pipe_p1_override),
      .pipe_p1_disc_b    (pipe_p1_disc_b),
      .pipe_next_pc_p1   (pipe_next_pc_p1),
      .pipe_p3_override  (pipe_p3_override),
      .pipe_next_pc_p3   (pipe_next_pc_p3),
      .pipe_cmt_valid    (2'b00),
      .pipe_park_valid   (pipe_park_valid),
      .pipe_park_ready   (pipe_park_ready),
      .pipe_valid_p0     (pipe_valid_p0),
      .pipe_hart_p0      (pipe_hart_p0),
      .pipe_pc_p0        (),
      .pipe_blank_p0     (),
      .pipe_expect_p0    (),
      .pipe_seq_p0       (),
      .pipe_cause_p0     (),
      .pipe_pc_valid_p0  (),
      .pipe_first_p0     (pipe_first_p0),
      .pipe_eligible_p0  (pipe_eligible_p0),
      .pipe_credit2_p0   (),
      .pipe_older_p0     (),
      .pipe_train_take_p0(),
      .pipe_train_lost_p0()
  );

  // Only hist_repairing of the history unit is observed, so the proof keeps
  // its replay control and drops the history data path. Inputs that only
  // feed the histories are tied off.
  akb_hist #(
      .FTQ_DEPTH    (48),
      .RS_DEPTH     (RS_DEPTH),
      .SNAP_INTERVAL(SNAP_INTERVAL)
  ) u_hist (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_key0          (32'd0),
      .ctl_key1          (32'd0),
      .pipe_valid_p1     ('0),
      .pipe_hart_p1      (1'b0),
      .pipe_pc_p1        ('0),
      .pipe_blank_p1     (1'b0),
      .pipe_slot_valid_p1('0),
      .pipe_slot_off_p1  ('0),
      .pipe_slot_type_p1 ('0),
      .pipe_reach_p1     ('0),
      .pipe_taken_p1     ('0),
      .pipe_p1_disc_b    (1'b0),
      .bfn_status_p1     ('0),
      .loop_id_p2        ('0),
      .pipe_hart_p3      (1'b0),
      .pipe_p3_override  (1'b0),
      .pipe_blk_p3       ('0),
      .pipe_park_valid   (2'b00),
      .pipe_park_load    (2'b00),
      .pipe_cmt_valid    ('0),
      .pipe_cmt_hart     (1'b0),
      .pipe_cmt_idx      ('0),
      .pipe_cmt_entry    ('0),
      .ftq_head_idx      (ftq_head_idx),
      .ftq_rd_valid_rd   (ftq_rd_valid_rd),
      .ftq_rd_all_rd     (ftq_rd_all_rd),
      .ftq_rd_idx_rd     (ftq_rd_idx_rd),
      .ftq_rd_off_rd     ('0),
      .ftq_rd_taken_rd   ('0),
      .ftq_rd_type_rd    ('0),
      .ftq_rt_valid      (ftq_rt_valid),
      .ftq_rt_hart       (ftq_rt_hart),
      .ftq_rt_idx        (ftq_rt_idx),
      .ftq_rt_outcome    ('0),
      .ftq_rt_entry      ('0),
      .hist_w1d_row_p1   (),
      .hist_rs_valid_p1  (),
      .hist_rs_out_p1    (),
      .hist_ghist_p1     (),
      .hist_path_p1      (),
      .hist_sc_short_p1  (),
      .hist_sc_long_p1   (),
      .hist_loop_cnt_p2  (),
      .hist_repairing    (hist_repairing),
      .hist_w1d_row_rt   (),
      .hist_rs_valid_rt  (),
      .hist_rs_out_rt    (),
      .hist_ghist_rt     (),
      .hist_path_rt      (),
      .hist_loop_cnt_rt  (),
      .hist_sc_short_rt  (),
      .hist_sc_long_rt   (),
      .hist_events       ()
  );

  // ==========================================================================
  // Input rules
  // ==========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  // Cycles since the port of the last accepted redirect of each hart, while
  // its restart block has not issued
  logic [1:0] wait_q;
  logic [2:0] age_q[2];
  logic [1:0] issue;

  for (genvar hart = 0; hart < 2; hart++) begin : g_wait
    assign issue[hart] = pipe_valid_p0[0] && pipe_hart_p0 == hart;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q[hart] <= 1'b0;
        age_q[hart]  <= 3'd0;
      end else if (ftq_rd_valid_rd[hart]) begin
        wait_q[hart] <= 1'b1;
        age_q[hart]  <= 3'd2;
      end else if (wait_q[hart]) begin
        wait_q[hart] <= !issue[hart];
        if (age_q[hart] != 3'd7) age_q[hart] <= age_q[hart] + 3'd1;
      end
    end
  end

  // A redirect empties the park register of its hart, and the hart issues
  // nothing to refill it before its restart block. The mode hold of a drain
  // and a full park register of the other hart are left out, see the
  // verification document.
  always @(posedge clk) begin
    if (first_q) asm_reset_first : assume (!rst_n);
    if (!TWO_HART) asm_one_hart : assume (!ftq_rd_valid_rd[1] && !pipe_park_valid[1] && !pipe_park_ready[1]);
    asm_exe_rd : assume ((ftq_rd_exe_rd & ~ftq_rd_valid_rd) == 2'b00);
    asm_rt_lanes : assume (!ftq_rt_valid[1] || ftq_rt_valid[0]);
    if (!TWO_HART) asm_rt_one_hart : assume (!ftq_rt_valid[0] || !ftq_rt_hart);
  end

  // Entries of a hart lie in its half of the 48 entries
  function automatic logic in_half(input int hart, input logic [5:0] idx);
    if (!TWO_HART) return idx < 6'd48;
    return hart == 0 ? idx < 6'd24 : (idx >= 6'd24 && idx < 6'd48);
  endfunction

  function automatic logic [5:0] half_next(input int hart, input logic [5:0] idx);
    if (!TWO_HART) return (idx == 6'd47) ? 6'd0 : idx + 6'd1;
    if (hart == 0) return (idx == 6'd23) ? 6'd0 : idx + 6'd1;
    return (idx == 6'd47) ? 6'd24 : idx + 6'd1;
  endfunction

  // Retire lanes name the head and the entry after it
  always @(posedge clk) begin
    if (ftq_rt_valid[0]) begin
      asm_rt_head : assume (ftq_rt_idx[5:0] == ftq_head_idx[ftq_rt_hart*6+:6]);
      asm_rt_next : assume (!ftq_rt_valid[1] || ftq_rt_idx[11:6] == half_next(ftq_rt_hart, ftq_rt_idx[5:0]));
    end
  end

  for (genvar hart = 0; hart < 2; hart++) begin : g_rule
    always @(posedge clk) begin
      asm_head_half : assume (in_half(hart, ftq_head_idx[hart*6+:6]));
      if (ftq_rd_valid_rd[hart]) asm_rd_half : assume (in_half(hart, ftq_rd_idx_rd[hart*6+:6]));
      if (rst_n && (wait_q[hart] || ftq_rd_valid_rd[hart])) begin
        asm_no_hold : assume (!ctl_hart_hold);
        asm_own_park : assume (!pipe_park_valid[hart] || ftq_rd_valid_rd[hart]);
        asm_other_park : assume (!pipe_park_ready[1-hart]);
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Hart whose redirect was accepted first. Of two in one cycle the execute
  // one, and hart 0 when both came from the same kind of port.
  logic older_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) older_q <= 1'b0;
    else if (ftq_rd_valid_rd == 2'b01) older_q <= 1'b1;
    else if (ftq_rd_valid_rd == 2'b10) older_q <= 1'b0;
    else if (ftq_rd_valid_rd == 2'b11) older_q <= ftq_rd_exe_rd == 2'b10;
  end

  for (genvar hart = 0; hart < 2; hart++) begin : g_prop
    always @(posedge clk) begin
      if (rst_n) begin
        ast_limit : assert property (!(wait_q[hart] && age_q[hart] == 3'(REPAIR_LIMIT)) || issue[hart]
                                     || ftq_rd_valid_rd[hart]);
        ast_alone : assert property (!(issue[hart] && wait_q[hart]) || !pipe_valid_p0[1]);
      end
    end
  end

  // The older redirect restarts first
  always @(posedge clk) begin
    if (rst_n && TWO_HART) begin
      ast_order : assert property (!(pipe_eligible_p0 == 2'b11 && pipe_first_p0 == 2'b11 && wait_q == 2'b11)
                                   || pipe_hart_p0 == older_q);
      cov_both : cover property (wait_q == 2'b11 && issue != 2'b00);
    end
  end

endmodule
