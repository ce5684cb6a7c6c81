// =============================================================================
// akb_ftq_fetch.v
// Two-lane fetch request register and hart selection
// =============================================================================

module akb_ftq_fetch (
    input wire clk,
    input wire rst_n,
    input wire ftq_two_hart_q,

    // Fetch request, lane l at field l
    output wire [ 1:0] fetch_valid_o,
    output wire        fetch_hart_o,
    output wire [11:0] fetch_ftq_idx_o,
    output wire [ 3:0] fetch_role_o,
    output wire [95:0] fetch_pc_o,
    output wire [ 7:0] fetch_end_o,
    output wire [ 1:0] fetch_cross_o,
    output wire [ 3:0] fetch_slot_valid_o,
    output wire [15:0] fetch_slot_offset_o,
    output wire [ 3:0] fetch_slot_taken_o,
    output wire [95:0] fetch_next_pc_o,
    input  wire [ 1:0] fetch_stall_i,

    // Queue state, hart h at field h
    input wire [11:0] ftq_fptr_q,
    input wire [11:0] ftq_fptr_nx,
    input wire [13:0] ftq_pend_q,
    input wire [ 1:0] ftq_rd_pend,
    input wire [63:0] ftq_discard_rd,

    // Commit bypass
    input wire [  1:0] pipe_cmt_valid,
    input wire         pipe_cmt_hart,
    input wire [  3:0] pipe_cmt_role,
    input wire [683:0] pipe_cmt_entry,

    // Entry reads: next and second unloaded entry of the picked hart, next
    // unloaded entry of the hart of the held request
    output wire [  17:0] ftq_fetch_rd_idx,
    input  wire [1025:0] ftq_fetch_view,
    input  wire [   5:0] ftq_fetch_role,

    // Pointer advance (entries loaded) and lane 0 acceptance, per hart
    output wire [3:0] ftq_fetch_load,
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

  // Request lane fields, packed
  localparam integer RQ_ROLE = 0;
  localparam integer RQ_PC = 2;
  localparam integer RQ_END = RQ_PC + PC_W;
  localparam integer RQ_CROSS = RQ_END + OFF_W;
  localparam integer RQ_SVALID = RQ_CROSS + 1;
  localparam integer RQ_SOFF = RQ_SVALID + 2;
  localparam integer RQ_STAKEN = RQ_SOFF + 2 * OFF_W;
  localparam integer RQ_NEXT = RQ_STAKEN + 2;
  localparam integer RQ_W = RQ_NEXT + PC_W;

  function [RQ_W-1:0] lane_of;
    input [CE_W-1:0] ce;
    input [1:0] role;
    reg [1:0] reach;
    reg [1:0] taken;
    begin
      reach = {ce[S1+AKB_CS_REACH_BIT], ce[S0+AKB_CS_REACH_BIT]};
      taken = {ce[S1+AKB_CS_TAKEN_BIT], ce[S0+AKB_CS_TAKEN_BIT]};
      lane_of = {
        ce[AKB_CE_NEXT_LSB+:PC_W],
        reach & taken,
        ce[S1+AKB_CS_OFF_LSB+:OFF_W],
        ce[S0+AKB_CS_OFF_LSB+:OFF_W],
        reach,
        ce[AKB_CE_CROSS_BIT],
        ce[AKB_CE_END_LSB+:OFF_W],
        ce[AKB_CE_PC_LSB+:PC_W],
        role
      };
    end
  endfunction

  reg  [        1:0] ftq_req_valid_q;
  reg                ftq_req_hart_q;
  reg  [2*IDX_W-1:0] ftq_req_idx_q;
  reg  [ 2*RQ_W-1:0] ftq_req_q;
  reg                ftq_last_hart_q;

  // ===========================================================================
  // Current request
  // ===========================================================================
  // A held lane whose entry a redirect discards in this cycle is withdrawn
  // at once, so fetch never sees a discarded block. Lane 1 is younger than
  // lane 0, so it goes whenever lane 0 goes.
  wire [        1:0] ftq_req_live;
  assign ftq_req_live[0] = ftq_req_valid_q[0] & ~ftq_discard_rd[ftq_req_idx_q[0+:IDX_W]];
  assign ftq_req_live[1] = ftq_req_valid_q[1] & ~ftq_discard_rd[ftq_req_idx_q[IDX_W+:IDX_W]];

  wire ftq_acc0 = ftq_req_live[0] & ~fetch_stall_i[0];
  wire ftq_acc1 = ftq_req_live[1] & ftq_acc0 & ~fetch_stall_i[1];

  assign ftq_fetch_acc = {ftq_acc0 & ftq_req_hart_q, ftq_acc0 & ~ftq_req_hart_q};

  // Lane 0 stays, lane 1 moves to lane 0, or a new request is picked
  wire ftq_hold = ftq_req_live[0] & ~ftq_acc0;
  wire ftq_carry = ftq_acc0 & ftq_req_live[1] & ~ftq_acc1;
  wire ftq_fresh = ~ftq_hold & ~ftq_carry;

  // ===========================================================================
  // Unloaded entries per hart
  // ===========================================================================
  // Entry j of a hart's unloaded sequence is stored when its pending count
  // exceeds j, and otherwise comes from the commit bus of this cycle. A hart
  // with a redirect in its port register loads nothing, so a request is never
  // loaded from an entry that the redirect discards.
  reg [1:0] ftq_av0;
  reg [1:0] ftq_av1;
  reg [1:0] ftq_st_av;

  integer h;
  always @(*) begin
    for (h = 0; h < 2; h = h + 1) begin : hart_avail
      reg [CNT_W-1:0] pend;
      reg             mine;
      reg             on;
      pend = ftq_pend_q[h*CNT_W+:CNT_W];
      mine = (pipe_cmt_hart == h[0]);
      on = ~ftq_rd_pend[h] & ((h == 0) | ftq_two_hart_q);
      ftq_st_av[h] = on & (pend != {CNT_W{1'b0}});
      ftq_av0[h] = ftq_st_av[h] | (on & mine & pipe_cmt_valid[0]);
      ftq_av1[h] = on & ((pend > 1) | ((pend == 1) & mine & pipe_cmt_valid[0]) |
                         ((pend == 0) & mine & pipe_cmt_valid[1]));
    end
  end

  // ===========================================================================
  // Hart pick and reads
  // ===========================================================================
  // The read index is picked from stored entries alone. A hart whose next
  // entry is stored is picked either way, so the commit bus only selects
  // data. The held hart reads its own port, so the stall inputs select data
  // rather than a read index.
  wire ftq_pick = (ftq_av0[0] & ftq_av0[1]) ? ~ftq_last_hart_q : ftq_av0[1];
  wire ftq_st_pick = (ftq_st_av[0] & ftq_st_av[1]) ? ~ftq_last_hart_q : ftq_st_av[1];

  assign ftq_fetch_rd_idx = {
    ftq_fptr_q[ftq_req_hart_q*IDX_W+:IDX_W],
    ftq_fptr_nx[ftq_st_pick*IDX_W+:IDX_W],
    ftq_fptr_q[ftq_st_pick*IDX_W+:IDX_W]
  };

  wire [CE_W-1:0] ftq_view_first = ftq_fetch_view[0*CE_W+:CE_W];
  wire [CE_W-1:0] ftq_view_second = ftq_fetch_view[1*CE_W+:CE_W];
  wire [CE_W-1:0] ftq_view_held = ftq_fetch_view[2*CE_W+:CE_W];

  wire [CNT_W-1:0] ftq_pend_pick = ftq_pend_q[ftq_pick*CNT_W+:CNT_W];
  wire [CNT_W-1:0] ftq_pend_held = ftq_pend_q[ftq_req_hart_q*CNT_W+:CNT_W];

  wire [RQ_W-1:0] ftq_cmt_lane0 = lane_of(pipe_cmt_entry[0+:CE_W], pipe_cmt_role[1:0]);
  wire [RQ_W-1:0] ftq_cmt_lane1 = lane_of(pipe_cmt_entry[CE_W+:CE_W], pipe_cmt_role[3:2]);

  // Sources of the picked hart's first two unloaded entries
  wire [RQ_W-1:0] ftq_src_first = (ftq_pend_pick != 0) ? lane_of(
      ftq_view_first, ftq_fetch_role[1:0]
  ) : ftq_cmt_lane0;
  wire [RQ_W-1:0] ftq_src_second = (ftq_pend_pick > 1) ? lane_of(
      ftq_view_second, ftq_fetch_role[3:2]
  ) : (ftq_pend_pick == 1) ? ftq_cmt_lane0 : ftq_cmt_lane1;

  // Source of the held hart's next unloaded entry
  wire [RQ_W-1:0] ftq_src_held = (ftq_pend_held != 0) ? lane_of(
      ftq_view_held, ftq_fetch_role[5:4]
  ) : ftq_cmt_lane0;

  wire [IDX_W-1:0] ftq_idx_first = ftq_fptr_q[ftq_pick*IDX_W+:IDX_W];
  wire [IDX_W-1:0] ftq_idx_second = ftq_fptr_nx[ftq_pick*IDX_W+:IDX_W];
  wire [IDX_W-1:0] ftq_idx_held = ftq_fptr_q[ftq_req_hart_q*IDX_W+:IDX_W];

  // ===========================================================================
  // Next request
  // ===========================================================================
  wire ftq_held_av = ftq_av0[ftq_req_hart_q];
  wire ftq_fill = ftq_hold & ~ftq_req_live[1] & ftq_held_av;
  wire ftq_carry_fill = ftq_carry & ftq_held_av;
  wire ftq_new0 = ftq_fresh & ftq_av0[ftq_pick];
  wire ftq_new1 = ftq_new0 & ftq_av1[ftq_pick];

  wire [1:0] ftq_held_load = {1'b0, ftq_fill | ftq_carry_fill};
  wire [1:0] ftq_new_load = {ftq_new1, ftq_new0 & ~ftq_new1};

  // Entries loaded per hart: the held hart or the picked hart, never both
  assign ftq_fetch_load[1:0] = (~ftq_fresh & ~ftq_req_hart_q) ? ftq_held_load :
                               (ftq_fresh & ~ftq_pick) ? ftq_new_load : 2'd0;
  assign ftq_fetch_load[3:2] = (~ftq_fresh & ftq_req_hart_q) ? ftq_held_load :
                               (ftq_fresh & ftq_pick) ? ftq_new_load : 2'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftq_req_valid_q <= 2'b00;
      ftq_req_hart_q  <= 1'b0;
      ftq_req_idx_q   <= {2 * IDX_W{1'b0}};
      ftq_req_q       <= {2 * RQ_W{1'b0}};
      ftq_last_hart_q <= 1'b1;
    end else if (ftq_hold) begin
      ftq_req_valid_q[1] <= ftq_req_live[1] | ftq_fill;
      if (ftq_fill) begin
        ftq_req_idx_q[IDX_W+:IDX_W] <= ftq_idx_held;
        ftq_req_q[RQ_W+:RQ_W]       <= ftq_src_held;
      end
    end else if (ftq_carry) begin
      ftq_req_valid_q             <= {ftq_held_av, 1'b1};
      ftq_req_idx_q[0+:IDX_W]     <= ftq_req_idx_q[IDX_W+:IDX_W];
      ftq_req_q[0+:RQ_W]          <= ftq_req_q[RQ_W+:RQ_W];
      ftq_req_idx_q[IDX_W+:IDX_W] <= ftq_idx_held;
      ftq_req_q[RQ_W+:RQ_W]       <= ftq_src_held;
    end else begin
      ftq_req_valid_q <= {ftq_new1, ftq_new0};
      if (ftq_new0) begin
        ftq_req_hart_q  <= ftq_pick;
        ftq_last_hart_q <= ftq_pick;
        ftq_req_idx_q   <= {ftq_idx_second, ftq_idx_first};
        ftq_req_q       <= {ftq_src_second, ftq_src_first};
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  genvar l;
  generate
    for (l = 0; l < 2; l = l + 1) begin : g_lane
      wire [RQ_W-1:0] rq = ftq_req_q[l*RQ_W+:RQ_W];
      assign fetch_role_o[l*2+:2]        = rq[RQ_ROLE+:2];
      assign fetch_pc_o[l*48+:48]        = {rq[RQ_PC+:PC_W], 1'b0};
      assign fetch_end_o[l*OFF_W+:OFF_W] = rq[RQ_END+:OFF_W];
      assign fetch_cross_o[l]            = rq[RQ_CROSS];
      assign fetch_slot_valid_o[l*2+:2]  = rq[RQ_SVALID+:2];
      assign fetch_slot_offset_o[l*8+:8] = rq[RQ_SOFF+:2*OFF_W];
      assign fetch_slot_taken_o[l*2+:2]  = rq[RQ_STAKEN+:2];
      assign fetch_next_pc_o[l*48+:48]   = {rq[RQ_NEXT+:PC_W], 1'b0};
    end
  endgenerate

  assign fetch_valid_o   = ftq_req_live;
  assign fetch_hart_o    = ftq_req_hart_q;
  assign fetch_ftq_idx_o = ftq_req_idx_q;

endmodule
