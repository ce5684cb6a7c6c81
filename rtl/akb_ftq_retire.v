// =============================================================================
// akb_ftq_retire.v : Retire intake, hold queue and retire outputs
// =============================================================================

module akb_ftq_retire (
    input wire clk,
    input wire rst_n,
    input wire ctl_ready,

    // Retire port
    input wire       ret_valid_i,
    input wire       ret_hart_i,
    input wire [5:0] ret_ftq_idx_i,
    input wire [3:0] ret_outcome_i,

    // Queue state, hart h at field h
    input wire [ 11:0] ftq_head_q,
    input wire [ 13:0] ftq_count_q,
    input wire [345:0] ftq_head0_view,
    input wire [345:0] ftq_head1_view,

    // Redirects of this cycle
    input wire [ 1:0] ftq_rd_valid_rd,
    input wire [ 1:0] ftq_rd_all_rd,
    input wire [11:0] ftq_rd_idx_rd,

    // Retire outputs
    output wire         ftq_rt_valid,
    output wire         ftq_rt_hart,
    output wire [  5:0] ftq_rt_idx,
    output wire [  3:0] ftq_rt_outcome,
    output wire [335:0] ftq_rt_entry,
    output wire [ 46:0] ftq_rt_next_pc,
    output wire         ftq_rt_disc_valid,
    output wire [  3:0] ftq_rt_disc_off,
    output wire [  2:0] ftq_rt_disc_type,
    output wire         ftq_rt_disc_cmp,
    output wire         ftq_rt_disc_taken,
    output wire [  1:0] ftq_rt_ok,

    // Checker visibility
    output wire ftq_rt_ignored,
    output wire ftq_rt_held,
    output wire ftq_rq_overflow
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "akb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IDX_W = AKB_FTQ_IDX_W;
  localparam integer CNT_W = AKB_FTQ_IDX_W + 1;
  localparam integer CE_W = AKB_CE_W;
  localparam integer PC_W = AKB_PC_W;
  localparam integer DISC_W = 10;
  localparam integer REQ_W = 1 + IDX_W + 2 * AKB_SLOTS;
  localparam integer RQ_DEPTH = 4;
  localparam integer RQ_PTR_W = 2;

  // ===========================================================================
  // Port register
  // ===========================================================================
  reg             ftq_in_valid_q;
  reg [REQ_W-1:0] ftq_in_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftq_in_valid_q <= 1'b0;
      ftq_in_q       <= {REQ_W{1'b0}};
    end else begin
      ftq_in_valid_q <= ret_valid_i & ctl_ready;
      if (ret_valid_i) begin
        ftq_in_q <= {ret_hart_i, ret_ftq_idx_i, ret_outcome_i};
      end
    end
  end

  // ===========================================================================
  // Hold queue
  // ===========================================================================
  // A retire that names the entry of a redirect taken in the same cycle waits
  // one cycle, and the retires behind it queue up in order. The port has no
  // backpressure, so the queue covers back-to-back holds.
  reg [REQ_W-1:0] ftq_rq_q[0:RQ_DEPTH-1];
  reg [RQ_PTR_W-1:0] ftq_rq_rd_q;
  reg [RQ_PTR_W-1:0] ftq_rq_wr_q;
  reg [RQ_PTR_W:0] ftq_rq_cnt_q;

  wire ftq_rq_any = (ftq_rq_cnt_q != 0);
  wire [REQ_W-1:0] ftq_cand = ftq_rq_any ? ftq_rq_q[ftq_rq_rd_q] : ftq_in_q;
  wire ftq_cand_valid = ftq_rq_any | ftq_in_valid_q;

  wire ftq_cand_hart = ftq_cand[REQ_W-1];
  wire [IDX_W-1:0] ftq_cand_idx = ftq_cand[2*AKB_SLOTS+:IDX_W];
  wire [3:0] ftq_cand_out = ftq_cand[0+:2*AKB_SLOTS];

  wire ftq_hold = ftq_cand_valid & ftq_rd_valid_rd[ftq_cand_hart] & ~ftq_rd_all_rd[ftq_cand_hart] &
                  (ftq_rd_idx_rd[ftq_cand_hart*IDX_W+:IDX_W] == ftq_cand_idx);
  wire ftq_proc = ftq_cand_valid & ~ftq_hold;

  wire ftq_push = ftq_in_valid_q & (ftq_rq_any | ftq_hold);
  wire ftq_pop = ftq_rq_any & ftq_proc;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftq_rq_rd_q  <= {RQ_PTR_W{1'b0}};
      ftq_rq_wr_q  <= {RQ_PTR_W{1'b0}};
      ftq_rq_cnt_q <= {(RQ_PTR_W + 1) {1'b0}};
    end else begin
      if (ftq_push && (!ftq_rq_cnt_q[RQ_PTR_W] || ftq_pop)) begin
        ftq_rq_wr_q <= ftq_rq_wr_q + 1'b1;
      end
      if (ftq_pop) begin
        ftq_rq_rd_q <= ftq_rq_rd_q + 1'b1;
      end
      if ((ftq_push && (!ftq_rq_cnt_q[RQ_PTR_W] || ftq_pop)) && !ftq_pop) begin
        ftq_rq_cnt_q <= ftq_rq_cnt_q + 1'b1;
      end else if (ftq_pop && !ftq_push) begin
        ftq_rq_cnt_q <= ftq_rq_cnt_q - 1'b1;
      end
    end
  end

  integer q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (q = 0; q < RQ_DEPTH; q = q + 1) begin
        ftq_rq_q[q] <= {REQ_W{1'b0}};
      end
    end else if (ftq_push && (!ftq_rq_cnt_q[RQ_PTR_W] || ftq_pop)) begin
      ftq_rq_q[ftq_rq_wr_q] <= ftq_in_q;
    end
  end

  assign ftq_rq_overflow = ftq_push & ftq_rq_cnt_q[RQ_PTR_W] & ~ftq_pop;
  assign ftq_rt_held = ftq_hold;

  // ===========================================================================
  // Processing
  // ===========================================================================
  wire [IDX_W-1:0] ftq_head = ftq_head_q[ftq_cand_hart*IDX_W+:IDX_W];
  wire [CNT_W-1:0] ftq_count = ftq_count_q[ftq_cand_hart*CNT_W+:CNT_W];
  wire ftq_names_head = (ftq_cand_idx == ftq_head) & (ftq_count != 0);

  wire ftq_ok = ftq_proc & ftq_names_head;
  assign ftq_rt_ignored = ftq_proc & ~ftq_names_head;
  assign ftq_rt_ok = {ftq_ok & ftq_cand_hart, ftq_ok & ~ftq_cand_hart};

  wire [CE_W+DISC_W-1:0] ftq_view = ftq_cand_hart ? ftq_head1_view : ftq_head0_view;
  wire [DISC_W-1:0] ftq_disc = ftq_ok ? ftq_view[CE_W+:DISC_W] : {DISC_W{1'b0}};

  assign ftq_rt_valid      = ftq_ok;
  assign ftq_rt_hart       = ftq_ok & ftq_cand_hart;
  assign ftq_rt_idx        = ftq_ok ? ftq_cand_idx : {IDX_W{1'b0}};
  assign ftq_rt_outcome    = ftq_ok ? ftq_cand_out : 4'd0;
  assign ftq_rt_entry      = ftq_ok ? ftq_view[0+:CE_W] : {CE_W{1'b0}};
  assign ftq_rt_next_pc    = ftq_ok ? ftq_view[AKB_CE_NEXT_LSB+:PC_W] : {PC_W{1'b0}};
  assign ftq_rt_disc_valid = ftq_disc[0];
  assign ftq_rt_disc_off   = ftq_disc[4:1];
  assign ftq_rt_disc_type  = ftq_disc[7:5];
  assign ftq_rt_disc_cmp   = ftq_disc[8];
  assign ftq_rt_disc_taken = ftq_disc[9];

endmodule
