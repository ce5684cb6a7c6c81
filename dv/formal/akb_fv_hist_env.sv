// =============================================================================
// akb_fv_hist_env.sv
// Input rules of the history unit for proofs
// =============================================================================

module akb_fv_hist_env #(
    parameter int FTQ_DEPTH = 4
) (
    input logic        clk,
    input logic        rst_n,
    input logic        ctl_two_hart,

    input logic [ 1:0] pipe_valid_p1,
    input logic        pipe_hart_p1,
    input logic        pipe_hart_p3,
    input logic        pipe_p3_override,
    input logic [ 1:0] pipe_cmt_valid,
    input logic        pipe_cmt_hart,
    input logic [11:0] pipe_cmt_idx,

    input logic [11:0] ftq_head_idx,
    input logic [ 1:0] ftq_rd_valid_rd,
    input logic [ 1:0] ftq_rd_all_rd,
    input logic [11:0] ftq_rd_idx_rd,
    input logic [ 1:0] ftq_rt_valid,
    input logic        ftq_rt_hart,
    input logic [11:0] ftq_rt_idx,

    input logic [ 1:0] hist_repairing,

    // Queue shadow, hart h at field h
    output logic [11:0] env_head,
    output logic [11:0] env_tail,
    output logic [ 7:0] env_count
);

  localparam int HALF = FTQ_DEPTH / 2;

  // ==========================================================================
  // First cycle and mode
  // ==========================================================================

  logic first_q = 1'b1;
  logic two_hart_q;

  always_ff @(posedge clk) begin
    first_q    <= 1'b0;
    two_hart_q <= ctl_two_hart;
  end

  // The proof starts in reset. The mode is fixed for a run because a mode
  // change waits for both FTQ halves to empty.
  always @(posedge clk) begin
    if (first_q) asm_reset_first : assume (!rst_n);
    if (!first_q) asm_mode_fixed : assume (ctl_two_hart == two_hart_q);
  end

  // Units in reset drive nothing
  // Lane 1 never goes without lane 0
  always @(posedge clk) begin
    asm_lane_p1 : assume (!pipe_valid_p1[1] || pipe_valid_p1[0]);
    asm_lane_cmt : assume (!pipe_cmt_valid[1] || pipe_cmt_valid[0]);
    asm_lane_rt : assume (!ftq_rt_valid[1] || ftq_rt_valid[0]);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      asm_reset_cmt : assume (pipe_cmt_valid == 2'b00);
      asm_reset_rt : assume (ftq_rt_valid == 2'b00);
      asm_reset_rd : assume (ftq_rd_valid_rd == 2'b00);
      asm_reset_p1 : assume (pipe_valid_p1 == 2'b00);
      asm_reset_p3 : assume (!pipe_p3_override);
    end
  end

  // ==========================================================================
  // Ring helpers
  // ==========================================================================

  function automatic logic [5:0] ring_base(input int hart);
    return (ctl_two_hart && hart == 1) ? 6'(HALF) : 6'd0;
  endfunction

  function automatic logic [3:0] ring_size();
    return ctl_two_hart ? 4'(HALF) : 4'(FTQ_DEPTH);
  endfunction

  function automatic logic [5:0] ring_add(input int hart, input logic [5:0] idx, input logic [3:0] step);
    logic [6:0] rel;
    rel = 7'(idx - ring_base(hart)) + 7'(step);
    if (rel >= 7'(ring_size())) rel = rel - 7'(ring_size());
    return ring_base(hart) + 6'(rel);
  endfunction

  // Distance from the head, valid for an index inside the ring
  function automatic logic [3:0] ring_dist(input int hart, input logic [5:0] head, input logic [5:0] idx);
    if (idx >= head) return 4'(idx - head);
    return 4'(idx + 6'(ring_size()) - head);
  endfunction

  function automatic logic in_ring(input int hart, input logic [5:0] idx);
    return (idx >= ring_base(hart)) && (7'(idx) < 7'(ring_base(hart)) + 7'(ring_size()));
  endfunction

  // ==========================================================================
  // Queue shadow per hart
  // ==========================================================================

  for (genvar hart = 0; hart < 2; hart++) begin : g_hart

    logic [5:0] head_q;
    logic [3:0] count_q;
    logic [5:0] tail;
    logic [5:0] rd_idx;
    logic [3:0] rd_dist;
    logic       rd_part;
    logic       cmt;
    logic       rt;
    logic [1:0] cmt_n;
    logic [1:0] rt_n;
    logic [3:0] count_rd;
    logic [2:0] quiet_q;
    logic       quiet;
    logic       started_q;

    assign tail    = ring_add(hart, head_q, count_q);
    assign rd_idx  = ftq_rd_idx_rd[hart*6+:6];
    assign rd_dist = ring_dist(hart, head_q, rd_idx);
    assign rd_part = ftq_rd_valid_rd[hart] && !ftq_rd_all_rd[hart];
    assign cmt     = pipe_cmt_valid[0] && (pipe_cmt_hart == hart);
    assign rt      = ftq_rt_valid[0] && (ftq_rt_hart == hart);
    assign cmt_n   = cmt ? 2'(pipe_cmt_valid[0]) + 2'(pipe_cmt_valid[1]) : 2'd0;
    assign rt_n    = rt ? 2'(ftq_rt_valid[0]) + 2'(ftq_rt_valid[1]) : 2'd0;

    assign count_rd = rd_dist + 4'd1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q  <= (hart == 1) ? 6'(HALF) : 6'd0;
        count_q <= 4'd0;
      end else begin
        if (rt) head_q <= ring_add(hart, head_q, 4'(rt_n));
        if (ftq_rd_all_rd[hart]) count_q <= 4'd0;
        else if (ftq_rd_valid_rd[hart]) count_q <= count_rd - 4'(rt_n);
        else count_q <= count_q + 4'(cmt_n) - 4'(rt_n);
      end
    end

    assign env_head[hart*6+:6]  = head_q;
    assign env_tail[hart*6+:6]  = tail;
    assign env_count[hart*4+:4] = count_q;

    // P0 of the hart is idle in the accepting cycle and while it repairs, so
    // its next block is in P1 one cycle and in P3 three cycles after such a
    // cycle. Stage valid bits still show a block that a redirect kills in the
    // same cycle, and the commit bus does not.
    assign quiet = ftq_rd_valid_rd[hart] || hist_repairing[hart];

    // A hart issues blocks only after a redirect has started it
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        quiet_q   <= 3'd0;
        started_q <= 1'b0;
      end else begin
        quiet_q <= {quiet_q[1:0], quiet};
        if (ftq_rd_valid_rd[hart]) started_q <= 1'b1;
      end
    end

    always @(posedge clk) begin
      if (rst_n && !first_q) begin
        if (hart == 1 && !ctl_two_hart) begin
          asm_idle_cmt : assume (!cmt);
          asm_idle_rt : assume (!rt);
          asm_idle_rd : assume (!ftq_rd_valid_rd[hart]);
          asm_idle_p1 : assume (!(pipe_valid_p1[0] && pipe_hart_p1 == hart));
          asm_idle_p3 : assume (!(pipe_p3_override && pipe_hart_p3 == hart));
        end else begin
          asm_head : assume (ftq_head_idx[hart*6+:6] == head_q);
        end

        // Commit at the tail of a hart with free entries, lane 1 after it
        if (cmt) begin
          asm_cmt_free : assume (count_q + 4'(cmt_n) <= ring_size());
          asm_cmt_tail : assume (pipe_cmt_idx[5:0] == tail);
          asm_cmt_next : assume (!pipe_cmt_valid[1] || pipe_cmt_idx[11:6] == ring_add(hart, tail, 4'd1));
          asm_cmt_quiet : assume (!quiet && quiet_q == 3'd0);
        end

        // Retire names the head of a hart that holds entries, lane 1 the
        // entry after it
        if (rt) begin
          asm_rt_held : assume (count_q >= 4'(rt_n));
          asm_rt_head : assume (ftq_rt_idx[5:0] == head_q);
          asm_rt_next : assume (!ftq_rt_valid[1] || ftq_rt_idx[11:6] == ring_add(hart, head_q, 4'd1));
        end

        // A redirect names an entry the hart holds, and a retire of that
        // entry waits one cycle
        if (rd_part) begin
          asm_rd_ring : assume (in_ring(hart, rd_idx));
          asm_rd_held : assume (rd_dist < count_q);
          asm_rd_rt : assume (rd_dist >= 4'(rt_n));
        end

        if (pipe_valid_p1[0] && pipe_hart_p1 == hart) begin
          asm_p1_quiet : assume (!quiet_q[0]);
          asm_p1_started : assume (started_q);
        end
        if (pipe_p3_override && pipe_hart_p3 == hart)
          asm_p3_quiet : assume (quiet_q == 3'd0);
      end
    end

  end

endmodule
