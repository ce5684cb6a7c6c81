// =============================================================================
// akb_ftq_fetch.v
// Fetch request register and hart selection
// =============================================================================

module akb_ftq_fetch (
    input wire clk,
    input wire rst_n,
    input wire ftq_two_hart_q,

    // Fetch request
    output wire        fetch_valid_o,
    output wire        fetch_hart_o,
    output wire [ 5:0] fetch_ftq_idx_o,
    output wire [47:0] fetch_pc_o,
    output wire [ 3:0] fetch_end_o,
    output wire        fetch_cross_o,
    output wire [ 1:0] fetch_slot_valid_o,
    output wire [ 7:0] fetch_slot_offset_o,
    output wire [ 1:0] fetch_slot_taken_o,
    output wire [47:0] fetch_next_pc_o,
    input  wire        fetch_stall_i,

    // Queue state, hart h at field h
    input wire [11:0] ftq_fptr_q,
    input wire [13:0] ftq_pend_q,
    input wire [ 1:0] ftq_rd_pend,
    input wire [63:0] ftq_discard_rd,

    // Commit bypass
    input wire         pipe_cmt_valid,
    input wire         pipe_cmt_hart,
    input wire [335:0] pipe_cmt_entry,

    // Entry read at the fetch pointer
    output wire [  5:0] ftq_fetch_rd_idx,
    input  wire [335:0] ftq_fetch_view,

    // Pointer advance and acceptance, per hart
    output wire [1:0] ftq_fetch_load,
    output wire [1:0] ftq_fetch_acc
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "akb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IDX_W = AKB_FTQ_IDX_W;
  localparam integer CNT_W = AKB_FTQ_IDX_W + 1;
  localparam integer PC_W = AKB_PC_W;
  localparam integer OFF_W = AKB_OFF_W;
  localparam integer CE_W = AKB_CE_W;
  localparam integer S0 = AKB_CE_SLOT_LSB;
  localparam integer S1 = AKB_CE_SLOT_LSB + AKB_CS_W;

  reg                ftq_req_valid_q;
  reg                ftq_req_hart_q;
  reg  [  IDX_W-1:0] ftq_req_idx_q;
  reg  [   PC_W-1:0] ftq_req_pc_q;
  reg  [  OFF_W-1:0] ftq_req_end_q;
  reg                ftq_req_cross_q;
  reg  [        1:0] ftq_req_svalid_q;
  reg  [2*OFF_W-1:0] ftq_req_soff_q;
  reg  [        1:0] ftq_req_staken_q;
  reg  [   PC_W-1:0] ftq_req_next_q;
  reg                ftq_last_hart_q;

  // ===========================================================================
  // Current request
  // ===========================================================================
  // A held request whose entry a redirect discards in this cycle is
  // withdrawn at once, so fetch never sees a discarded block.
  wire               ftq_req_kill = ftq_req_valid_q & ftq_discard_rd[ftq_req_idx_q];
  wire               ftq_req_live = ftq_req_valid_q & ~ftq_req_kill;
  wire               ftq_req_acc = ftq_req_live & ~fetch_stall_i;
  wire               ftq_can_load = ~ftq_req_live | ~fetch_stall_i;

  assign ftq_fetch_acc = {ftq_req_acc & ftq_req_hart_q, ftq_req_acc & ~ftq_req_hart_q};

  // ===========================================================================
  // Next request
  // ===========================================================================
  // A hart with a redirect in its port register loads nothing this cycle, so
  // a request is never loaded from an entry that the redirect discards.
  wire [CNT_W-1:0] ftq_pend0 = ftq_pend_q[0+:CNT_W];
  wire [CNT_W-1:0] ftq_pend1 = ftq_pend_q[CNT_W+:CNT_W];
  wire [1:0] ftq_cmt = {pipe_cmt_valid & pipe_cmt_hart, pipe_cmt_valid & ~pipe_cmt_hart};

  wire ftq_avail0 = ((ftq_pend0 != 0) | ftq_cmt[0]) & ~ftq_rd_pend[0];
  wire ftq_avail1 = ((ftq_pend1 != 0) | ftq_cmt[1]) & ~ftq_rd_pend[1] & ftq_two_hart_q;

  wire ftq_pick = (ftq_avail0 & ftq_avail1) ? ~ftq_last_hart_q : ftq_avail1;
  wire ftq_load = ftq_can_load & (ftq_avail0 | ftq_avail1);

  wire ftq_bypass = ftq_pick ? (ftq_pend1 == 0) : (ftq_pend0 == 0);

  assign ftq_fetch_rd_idx = ftq_fptr_q[ftq_pick*IDX_W+:IDX_W];
  assign ftq_fetch_load   = {ftq_load & ftq_pick, ftq_load & ~ftq_pick};

  wire [CE_W-1:0] ftq_src = ftq_bypass ? pipe_cmt_entry : ftq_fetch_view;

  wire [1:0] ftq_src_reach = {ftq_src[S1+AKB_CS_REACH_BIT], ftq_src[S0+AKB_CS_REACH_BIT]};
  wire [1:0] ftq_src_taken = {ftq_src[S1+AKB_CS_TAKEN_BIT], ftq_src[S0+AKB_CS_TAKEN_BIT]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftq_req_valid_q  <= 1'b0;
      ftq_req_hart_q   <= 1'b0;
      ftq_req_idx_q    <= {IDX_W{1'b0}};
      ftq_req_pc_q     <= {PC_W{1'b0}};
      ftq_req_end_q    <= {OFF_W{1'b0}};
      ftq_req_cross_q  <= 1'b0;
      ftq_req_svalid_q <= 2'b00;
      ftq_req_soff_q   <= {2 * OFF_W{1'b0}};
      ftq_req_staken_q <= 2'b00;
      ftq_req_next_q   <= {PC_W{1'b0}};
      ftq_last_hart_q  <= 1'b1;
    end else if (ftq_can_load) begin
      ftq_req_valid_q <= ftq_load;
      if (ftq_load) begin
        ftq_req_hart_q   <= ftq_pick;
        ftq_req_idx_q    <= ftq_fetch_rd_idx;
        ftq_req_pc_q     <= ftq_src[AKB_CE_PC_LSB+:PC_W];
        ftq_req_end_q    <= ftq_src[AKB_CE_END_LSB+:OFF_W];
        ftq_req_cross_q  <= ftq_src[AKB_CE_CROSS_BIT];
        ftq_req_svalid_q <= ftq_src_reach;
        ftq_req_soff_q   <= {ftq_src[S1+AKB_CS_OFF_LSB+:OFF_W], ftq_src[S0+AKB_CS_OFF_LSB+:OFF_W]};
        ftq_req_staken_q <= ftq_src_reach & ftq_src_taken;
        ftq_req_next_q   <= ftq_src[AKB_CE_NEXT_LSB+:PC_W];
        ftq_last_hart_q  <= ftq_pick;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign fetch_valid_o       = ftq_req_live;
  assign fetch_hart_o        = ftq_req_hart_q;
  assign fetch_ftq_idx_o     = ftq_req_idx_q;
  assign fetch_pc_o          = {ftq_req_pc_q, 1'b0};
  assign fetch_end_o         = ftq_req_end_q;
  assign fetch_cross_o       = ftq_req_cross_q;
  assign fetch_slot_valid_o  = ftq_req_svalid_q;
  assign fetch_slot_offset_o = ftq_req_soff_q;
  assign fetch_slot_taken_o  = ftq_req_staken_q;
  assign fetch_next_pc_o     = {ftq_req_next_q, 1'b0};

endmodule
