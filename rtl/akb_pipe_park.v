// =============================================================================
// akb_pipe_park.v
// Per-hart park registers and commit bus
// =============================================================================

module akb_pipe_park (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [ 11:0] ftq_free,
    input  wire [ 11:0] ftq_tail_idx,
    input  wire [  1:0] ftq_rd_valid_rd,
    input  wire         pipe_valid_p3,
    input  wire         pipe_hart_p3,
    input  wire [335:0] pipe_blk_p3,
    input  wire [ 93:0] pipe_target_p3,
    output wire [  1:0] pipe_park_valid,
    output wire [  1:0] pipe_park_ready,
    output wire [  1:0] pipe_park_nonblank,
    output wire [  1:0] pipe_park_load,
    output wire [  1:0] pipe_park_commit,
    output wire         pipe_p3_commit,
    output wire         pipe_cmt_valid,
    output wire         pipe_cmt_hart,
    output wire [  5:0] pipe_cmt_idx,
    output wire [335:0] pipe_cmt_entry,
    output wire [ 93:0] pipe_cmt_target
);

  // The shared definitions hold far more than this module uses.
  // verilator lint_off UNUSEDPARAM
  `include "akb_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer TGT_W = AKB_SLOTS * AKB_PC_W;

  // --------------------------------------------------------------------------
  // P3 block
  // --------------------------------------------------------------------------
  wire [AKB_HARTS-1:0] pipe_has_free;
  wire                 pipe_live_p3;

  assign pipe_live_p3   = pipe_valid_p3 & ~ftq_rd_valid_rd[pipe_hart_p3];
  assign pipe_p3_commit = pipe_live_p3 & pipe_has_free[pipe_hart_p3];

  // --------------------------------------------------------------------------
  // Park registers
  // --------------------------------------------------------------------------
  // A P3 block always has the bus, so a parked block commits in the first
  // cycle with a free entry and no P3 commit. Hart 0 wins a tie between parks.
  wire [AKB_HARTS*AKB_CE_W-1:0] pipe_park_entry;
  wire [   AKB_HARTS*TGT_W-1:0] pipe_park_target;

  genvar h;
  generate
    for (h = 0; h < AKB_HARTS; h = h + 1) begin : g_hart
      localparam [AKB_HART_W-1:0] HART = h;

      reg                 valid_q;
      reg  [AKB_CE_W-1:0] entry_q;
      reg  [   TGT_W-1:0] target_q;
      wire                earlier_commit;

      assign pipe_has_free[h] = |ftq_free[h*AKB_FTQ_IDX_W+:AKB_FTQ_IDX_W];

      if (h == 0) begin : g_first
        assign earlier_commit = 1'b0;
      end else begin : g_later
        assign earlier_commit = |pipe_park_commit[h-1:0];
      end

      assign pipe_park_load[h] = pipe_live_p3 & (pipe_hart_p3 == HART) & ~pipe_has_free[h];
      assign pipe_park_commit[h] = valid_q & ~ftq_rd_valid_rd[h] & pipe_has_free[h]
                                 & ~pipe_p3_commit & ~earlier_commit;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
        end else if (ftq_rd_valid_rd[h]) begin
          valid_q <= 1'b0;
        end else if (pipe_park_load[h]) begin
          valid_q <= 1'b1;
        end else if (pipe_park_commit[h]) begin
          valid_q <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (pipe_park_load[h]) begin
          entry_q  <= pipe_blk_p3;
          target_q <= pipe_target_p3;
        end
      end

      assign pipe_park_valid[h] = valid_q;
      assign pipe_park_ready[h] = valid_q & pipe_has_free[h];
      assign pipe_park_nonblank[h] = valid_q & ~entry_q[AKB_CE_BLANK_BIT];
      assign pipe_park_entry[h*AKB_CE_W+:AKB_CE_W] = entry_q;
      assign pipe_park_target[h*TGT_W+:TGT_W] = target_q;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Commit bus
  // --------------------------------------------------------------------------
  wire pipe_park_hart;

  assign pipe_park_hart = ~pipe_park_commit[0];
  assign pipe_cmt_valid = pipe_p3_commit | (|pipe_park_commit);
  assign pipe_cmt_hart = pipe_p3_commit ? pipe_hart_p3 : pipe_park_hart;
  assign pipe_cmt_idx = ftq_tail_idx[pipe_cmt_hart*AKB_FTQ_IDX_W+:AKB_FTQ_IDX_W];
  assign pipe_cmt_entry  = pipe_p3_commit ? pipe_blk_p3
                         : pipe_park_entry[pipe_park_hart*AKB_CE_W+:AKB_CE_W];
  assign pipe_cmt_target = pipe_p3_commit ? pipe_target_p3
                         : pipe_park_target[pipe_park_hart*TGT_W+:TGT_W];

endmodule
