// ============================================================================
// akb_fv_progress_top.sv
// Restart block within the repair limit
// ============================================================================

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
    input logic [11:0] ftq_free,
    input logic [ 1:0] ftq_rd_valid_rd,
    input logic [ 1:0] ftq_rd_all_rd,
    input logic [11:0] ftq_rd_idx_rd,
    input logic [93:0] ftq_rd_next_pc_rd,
    input logic [11:0] ftq_head_idx,
    input logic        ftq_rt_valid,
    input logic        ftq_rt_hart,
    input logic        trn_level_high,
    input logic        l0_hit_p0,
    input logic [46:0] l0_next_pc_p0,
    input logic        pipe_valid_p1,
    input logic        pipe_hart_p1,
    input logic        pipe_valid_p2,
    input logic        pipe_hart_p2,
    input logic        pipe_valid_p3,
    input logic        pipe_hart_p3,
    input logic        pipe_p1_override,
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
  logic       pipe_valid_p0;
  logic       pipe_hart_p0;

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
      .ftq_free          (ftq_free),
      .ftq_rd_valid_rd   (ftq_rd_valid_rd),
      .ftq_rd_next_pc_rd (ftq_rd_next_pc_rd),
      .hist_repairing    (hist_repairing),
      .trn_level_high    (trn_level_high),
      .l0_hit_p0         (l0_hit_p0),
      .l0_next_pc_p0     (l0_next_pc_p0),
      .pipe_valid_p1     (pipe_valid_p1),
      .pipe_hart_p1      (pipe_hart_p1),
      .pipe_valid_p2     (pipe_valid_p2),
      .pipe_hart_p2      (pipe_hart_p2),
      .pipe_valid_p3     (pipe_valid_p3),
      .pipe_hart_p3      (pipe_hart_p3),
      .pipe_p1_override  (pipe_p1_override),
      .pipe_next_pc_p1   (pipe_next_pc_p1),
      .pipe_p3_override  (pipe_p3_override),
      .pipe_next_pc_p3   (pipe_next_pc_p3),
      .pipe_park_valid   (pipe_park_valid),
      .pipe_park_ready   (pipe_park_ready),
      .pipe_valid_p0     (pipe_valid_p0),
      .pipe_hart_p0      (pipe_hart_p0),
      .pipe_pc_p0        (),
      .pipe_blank_p0     (),
      .pipe_pred_p0      (),
      .pipe_seq_p0       (),
      .pipe_pc_valid_p0  (),
      .pipe_first_p0     (),
      .pipe_eligible_p0  (),
      .pipe_train_take_p0(),
      .pipe_train_lost_p0()
  );

  // The replay engines of akb_hist alone drive hist_repairing. Their lane
  // data is left open, because it only feeds the histories.
  for (genvar hart = 0; hart < 2; hart++) begin : g_replay
    akb_hist_replay #(
        .RS_DEPTH     (RS_DEPTH),
        .SNAP_INTERVAL(SNAP_INTERVAL)
    ) u_replay (
        .clk               (clk),
        .rst_n             (rst_n),
        .hist_rd_valid     (ftq_rd_valid_rd[hart]),
        .hist_rd_all       (ftq_rd_all_rd[hart]),
        .hist_rd_idx       (ftq_rd_idx_rd[hart*6+:6]),
        .hist_head_idx     (ftq_head_idx[hart*6+:6]),
        .hist_rt_own       (ftq_rt_valid && ftq_rt_hart == hart),
        .hist_snap_sel     (),
        .hist_snap_in      ('0),
        .hist_snap_cnt_in  ('0),
        .hist_rep_in       ('0),
        .hist_rep_cnt_in   ('0),
        .hist_final_in     ('0),
        .hist_final_cnt_in ('0),
        .hist_fetch_idx    (),
        .hist_lane_reach   ('0),
        .hist_lane_cond    ('0),
        .hist_lane_taken   ('0),
        .hist_lane_nb      ('0),
        .hist_lane_tag     ('0),
        .hist_lane_path    ('0),
        .hist_lane_lhit    ('0),
        .hist_lane_ldir    ('0),
        .hist_lane_lid     ('0),
        .hist_flush        (),
        .hist_final_we     (),
        .hist_final_out    (),
        .hist_final_cnt_out(),
        .hist_spec_we      (),
        .hist_busy         (hist_repairing[hart])
    );
  end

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
    assign issue[hart] = pipe_valid_p0 && pipe_hart_p0 == hart;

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
  end

  // Entries of a hart lie in its half of the 48 entries
  function automatic logic in_half(input int hart, input logic [5:0] idx);
    if (!TWO_HART) return idx < 6'd48;
    return hart == 0 ? idx < 6'd24 : (idx >= 6'd24 && idx < 6'd48);
  endfunction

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

  for (genvar hart = 0; hart < 2; hart++) begin : g_prop
    always @(posedge clk) begin
      if (rst_n) begin
        ast_limit : assert property (!(wait_q[hart] && age_q[hart] == 3'(REPAIR_LIMIT)) || issue[hart]
                                     || ftq_rd_valid_rd[hart]);
      end
    end
  end

endmodule
