// =============================================================================
// akb_ftq_retire.v
// Retire intake and retire outputs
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
    output wire ftq_rt_ignored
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

  // ===========================================================================
  // Port register
  // ===========================================================================
  // The interface keeps a retire out of the cycle of a same-entry redirect,
  // so the entry read here already carries every correction.
  reg             ftq_in_valid_q;
  reg             ftq_in_hart_q;
  reg [IDX_W-1:0] ftq_in_idx_q;
  reg [      3:0] ftq_in_out_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftq_in_valid_q <= 1'b0;
      ftq_in_hart_q  <= 1'b0;
      ftq_in_idx_q   <= {IDX_W{1'b0}};
      ftq_in_out_q   <= 4'd0;
    end else begin
      ftq_in_valid_q <= ret_valid_i & ctl_ready;
      if (ret_valid_i) begin
        ftq_in_hart_q <= ret_hart_i;
        ftq_in_idx_q  <= ret_ftq_idx_i;
        ftq_in_out_q  <= ret_outcome_i;
      end
    end
  end

  // ===========================================================================
  // Processing
  // ===========================================================================
  wire [IDX_W-1:0] ftq_head = ftq_head_q[ftq_in_hart_q*IDX_W+:IDX_W];
  wire [CNT_W-1:0] ftq_count = ftq_count_q[ftq_in_hart_q*CNT_W+:CNT_W];
  wire ftq_names_head = (ftq_in_idx_q == ftq_head) & (ftq_count != 0);

  wire ftq_ok = ftq_in_valid_q & ftq_names_head;
  assign ftq_rt_ignored = ftq_in_valid_q & ~ftq_names_head;
  assign ftq_rt_ok = {ftq_ok & ftq_in_hart_q, ftq_ok & ~ftq_in_hart_q};

  wire [CE_W+DISC_W-1:0] ftq_view = ftq_in_hart_q ? ftq_head1_view : ftq_head0_view;
  wire [DISC_W-1:0] ftq_disc = ftq_ok ? ftq_view[CE_W+:DISC_W] : {DISC_W{1'b0}};

  assign ftq_rt_valid      = ftq_ok;
  assign ftq_rt_hart       = ftq_ok & ftq_in_hart_q;
  assign ftq_rt_idx        = ftq_ok ? ftq_in_idx_q : {IDX_W{1'b0}};
  assign ftq_rt_outcome    = ftq_ok ? ftq_in_out_q : 4'd0;
  assign ftq_rt_entry      = ftq_ok ? ftq_view[0+:CE_W] : {CE_W{1'b0}};
  assign ftq_rt_next_pc    = ftq_ok ? ftq_view[AKB_CE_NEXT_LSB+:PC_W] : {PC_W{1'b0}};
  assign ftq_rt_disc_valid = ftq_disc[0];
  assign ftq_rt_disc_off   = ftq_disc[4:1];
  assign ftq_rt_disc_type  = ftq_disc[7:5];
  assign ftq_rt_disc_cmp   = ftq_disc[8];
  assign ftq_rt_disc_taken = ftq_disc[9];

endmodule
