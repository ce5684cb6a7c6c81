// =============================================================================
// akb_ftq_retire.v
// Two-lane retire intake and retire outputs
// =============================================================================

module akb_ftq_retire (
    input wire clk,
    input wire rst_n,
    input wire ctl_ready,

    // Retire port, lane l at field l
    input wire [ 1:0] ret_valid_i,
    input wire        ret_hart_i,
    input wire [11:0] ret_ftq_idx_i,
    input wire [ 7:0] ret_outcome_i,

    // Queue state, hart h at field h
    input wire [11:0] ftq_head_q,
    input wire [11:0] ftq_head_nx,

    // Head, next entry and count in the next cycle
    input wire [11:0] ftq_head_n,
    input wire [11:0] ftq_head_nx_n,
    input wire [13:0] ftq_count_n,

    // Head and next entry of the retiring hart, their roles, and their
    // entries read one cycle ahead
    output wire [ 11:0] ftq_rt_rd_idx,
    output wire [ 11:0] ftq_rt_nx_idx,
    input  wire [703:0] ftq_rt_view,
    input  wire [  3:0] ftq_rt_view_role,

    // Retire outputs, lane l at field l
    output wire [  1:0] ftq_rt_valid,
    output wire         ftq_rt_hart,
    output wire [ 11:0] ftq_rt_idx,
    output wire [  3:0] ftq_rt_role,
    output wire [  7:0] ftq_rt_outcome,
    output wire [683:0] ftq_rt_entry,
    output wire [ 93:0] ftq_rt_next_pc,
    output wire [  1:0] ftq_rt_disc_valid,
    output wire [  7:0] ftq_rt_disc_off,
    output wire [  5:0] ftq_rt_disc_type,
    output wire [  1:0] ftq_rt_disc_cmp,
    output wire [  1:0] ftq_rt_disc_taken,

    // Retired lanes per hart, lane l of hart h at bit 2h+l
    output wire [3:0] ftq_rt_lanes,

    // Checker visibility
    output wire [1:0] ftq_rt_ignored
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
  localparam integer VIEW_W = CE_W + DISC_W;

  // ===========================================================================
  // Port register
  // ===========================================================================
  // The interface keeps a retire out of the cycle of a same-entry redirect,
  // so the entries read here already carry every correction.
  reg [        1:0] ftq_in_valid_q;
  reg               ftq_in_hart_q;
  reg [2*IDX_W-1:0] ftq_in_idx_q;
  reg [        7:0] ftq_in_out_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftq_in_valid_q <= 2'b00;
      ftq_in_hart_q  <= 1'b0;
      ftq_in_idx_q   <= {2 * IDX_W{1'b0}};
      ftq_in_out_q   <= 8'd0;
    end else begin
      ftq_in_valid_q <= ret_valid_i & {2{ctl_ready}};
      if (ret_valid_i[0]) begin
        ftq_in_hart_q <= ret_hart_i;
        ftq_in_idx_q  <= ret_ftq_idx_i;
        ftq_in_out_q  <= ret_outcome_i;
      end
    end
  end

  // ===========================================================================
  // Processing
  // ===========================================================================
  // Lane 0 must name the head. Lane 1 must name the entry after it and lane
  // 0 must be its FIRST, otherwise lane 1 is ignored and lane 0 retires alone.
  wire [IDX_W-1:0] ftq_head = ftq_head_q[ftq_in_hart_q*IDX_W+:IDX_W];
  wire [IDX_W-1:0] ftq_head_next = ftq_head_nx[ftq_in_hart_q*IDX_W+:IDX_W];

  assign ftq_rt_rd_idx = {ftq_head_next, ftq_head};

  // Entries of the next cycle's retire, for the port register's hart
  wire ftq_in_hart_n = ret_valid_i[0] ? ret_hart_i : ftq_in_hart_q;

  assign ftq_rt_nx_idx = {
    ftq_head_nx_n[ftq_in_hart_n*IDX_W+:IDX_W], ftq_head_n[ftq_in_hart_n*IDX_W+:IDX_W]
  };

  // Head matches and count checks of the port register, registered from
  // the next-cycle head and count, because behind the hart select of the
  // head they set the path from the port register to the history replay.
  wire [2*IDX_W-1:0] ftq_in_idx_n = ret_valid_i[0] ? ret_ftq_idx_i : ftq_in_idx_q;
  wire [CNT_W-1:0] ftq_count_sel_n = ftq_count_n[ftq_in_hart_n*CNT_W+:CNT_W];

  reg ftq_in_head_q;
  reg ftq_in_next_q;
  reg ftq_in_some_q;
  reg ftq_in_two_q;

  // Reset state, index 0 at the head of hart 0 and an empty queue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftq_in_head_q <= 1'b1;
      ftq_in_next_q <= 1'b0;
      ftq_in_some_q <= 1'b0;
      ftq_in_two_q  <= 1'b0;
    end else begin
      ftq_in_head_q <= (ftq_in_idx_n[0+:IDX_W] == ftq_rt_nx_idx[0+:IDX_W]);
      ftq_in_next_q <= (ftq_in_idx_n[IDX_W+:IDX_W] == ftq_rt_nx_idx[IDX_W+:IDX_W]);
      ftq_in_some_q <= (ftq_count_sel_n != {CNT_W{1'b0}});
      ftq_in_two_q  <= (ftq_count_sel_n > 1);
    end
  end

  wire ftq_ok0 = ftq_in_valid_q[0] & ftq_in_head_q & ftq_in_some_q;
  wire ftq_ok1 = ftq_in_valid_q[1] & ftq_ok0 & ftq_in_next_q & ftq_in_two_q &
                 (ftq_rt_view_role[1:0] == AKB_ROLE_FIRST);

  wire [1:0] ftq_ok = {ftq_ok1, ftq_ok0};

  assign ftq_rt_ignored = ftq_in_valid_q & ~ftq_ok;
  assign ftq_rt_lanes   = {ftq_ok & {2{ftq_in_hart_q}}, ftq_ok & {2{~ftq_in_hart_q}}};

  // ===========================================================================
  // Outputs
  // ===========================================================================
  genvar l;
  generate
    for (l = 0; l < 2; l = l + 1) begin : g_lane
      wire [VIEW_W-1:0] view = ftq_rt_view[l*VIEW_W+:VIEW_W];
      wire [DISC_W-1:0] disc = ftq_ok[l] ? view[CE_W+:DISC_W] : {DISC_W{1'b0}};

      assign ftq_rt_idx[l*IDX_W+:IDX_W] = ftq_ok[l] ? ftq_in_idx_q[l*IDX_W+:IDX_W] : {IDX_W{1'b0}};
      assign ftq_rt_role[l*2+:2] = ftq_ok[l] ? ftq_rt_view_role[l*2+:2] : AKB_ROLE_ALONE;
      assign ftq_rt_outcome[l*4+:4] = ftq_ok[l] ? ftq_in_out_q[l*4+:4] : 4'd0;
      assign ftq_rt_entry[l*CE_W+:CE_W] = ftq_ok[l] ? view[0+:CE_W] : {CE_W{1'b0}};
      assign ftq_rt_next_pc[l*PC_W+:PC_W] = ftq_ok[l] ? view[AKB_CE_NEXT_LSB+:PC_W] : {PC_W{1'b0}};
      assign ftq_rt_disc_valid[l] = disc[0];
      assign ftq_rt_disc_off[l*4+:4] = disc[4:1];
      assign ftq_rt_disc_type[l*3+:3] = disc[7:5];
      assign ftq_rt_disc_cmp[l] = disc[8];
      assign ftq_rt_disc_taken[l] = disc[9];
    end
  endgenerate

  assign ftq_rt_valid = ftq_ok;
  assign ftq_rt_hart  = ftq_ok0 & ftq_in_hart_q;

endmodule
