// =============================================================================
// akb_pipe_park.v
// Per-hart park registers and two-lane commit bus
// =============================================================================

module akb_pipe_park #(
    parameter integer FTQ_DEPTH = 48
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         ctl_two_hart,
    input  wire [ 11:0] ftq_free,
    input  wire [ 11:0] ftq_tail_idx,
    input  wire [  1:0] ftq_rd_valid_rd,
    input  wire [  1:0] pipe_live_p3,
    input  wire         pipe_hart_p3,
    input  wire [683:0] pipe_blk_p3,
    input  wire [187:0] pipe_target_p3,
    output wire [  1:0] pipe_park_valid,
    output wire [  1:0] pipe_park_ready,
    output wire [  1:0] pipe_park_nonblank,
    output wire [  1:0] pipe_park_load,
    output wire [  1:0] pipe_park_commit,
    output wire         pipe_p3_commit,
    output wire [  1:0] pipe_cmt_valid,
    output wire         pipe_cmt_hart,
    output wire [ 11:0] pipe_cmt_idx,
    output wire [  3:0] pipe_cmt_role,
    output wire [683:0] pipe_cmt_entry,
    output wire [187:0] pipe_cmt_target
);

  // The shared definitions hold far more than this module uses.
  // verilator lint_off UNUSEDPARAM
  `include "akb_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer TGT_W = AKB_SLOTS * AKB_PC_W;
  localparam integer IDX_W = AKB_FTQ_IDX_W;
  localparam integer HALF = FTQ_DEPTH / 2;
  localparam [IDX_W-1:0] HALF_IDX = HALF[IDX_W-1:0];
  localparam [IDX_W-1:0] HALF_LAST = HALF_IDX - {{(IDX_W - 1) {1'b0}}, 1'b1};
  localparam [IDX_W-1:0] FULL_LAST = FTQ_DEPTH[IDX_W-1:0] - {{(IDX_W - 1) {1'b0}}, 1'b1};

  // --------------------------------------------------------------------------
  // P3 block
  // --------------------------------------------------------------------------
  wire [AKB_HARTS-1:0] pipe_has_free;
  wire                 pipe_live0_p3;

  // A restart pair holds one block, so only lane 0 can park. The credit
  // check leaves two free entries for a pair that reaches P3.
  assign pipe_live0_p3  = pipe_live_p3[0] & ~ftq_rd_valid_rd[pipe_hart_p3];
  assign pipe_p3_commit = pipe_live0_p3 & pipe_has_free[pipe_hart_p3];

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

      assign pipe_park_load[h] = pipe_live0_p3 & (pipe_hart_p3 == HART) & ~pipe_has_free[h];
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
          entry_q  <= pipe_blk_p3[0+:AKB_CE_W];
          target_q <= pipe_target_p3[0+:TGT_W];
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
  // Lane 1 is zero when it does not commit, so the bus never shows a
  // discarded B. This puts the P3 check of A on the lane 1 fields.
  wire             pipe_park_hart;
  wire             pipe_cmt_pair;
  wire [IDX_W-1:0] pipe_idx0;
  wire [IDX_W-1:0] pipe_first_idx;
  wire [IDX_W-1:0] pipe_last_idx;
  wire [IDX_W-1:0] pipe_idx1;

  assign pipe_park_hart = ~pipe_park_commit[0];
  assign pipe_cmt_pair = pipe_p3_commit & pipe_live_p3[1];
  assign pipe_cmt_valid = {pipe_cmt_pair, pipe_p3_commit | (|pipe_park_commit)};
  assign pipe_cmt_hart = pipe_p3_commit ? pipe_hart_p3 : pipe_park_hart;

  // Lane 1 index, wrapping within the hart's half
  assign pipe_idx0 = ftq_tail_idx[pipe_cmt_hart*IDX_W+:IDX_W];
  assign pipe_first_idx = pipe_cmt_hart ? HALF_IDX : {IDX_W{1'b0}};
  assign pipe_last_idx = (pipe_cmt_hart | ~ctl_two_hart) ? FULL_LAST : HALF_LAST;
  assign pipe_idx1      = (pipe_idx0 == pipe_last_idx) ? pipe_first_idx
                        : pipe_idx0 + {{(IDX_W - 1) {1'b0}}, 1'b1};
  assign pipe_cmt_idx = {pipe_idx1, pipe_idx0};

  assign pipe_cmt_role  = pipe_cmt_pair ? {AKB_ROLE_SECOND, AKB_ROLE_FIRST}
                                        : {AKB_ROLE_ALONE, AKB_ROLE_ALONE};

  assign pipe_cmt_entry = pipe_p3_commit
      ? {pipe_blk_p3[AKB_CE_W+:AKB_CE_W] & {AKB_CE_W{pipe_cmt_pair}}, pipe_blk_p3[0+:AKB_CE_W]}
      : {{AKB_CE_W{1'b0}}, pipe_park_entry[pipe_park_hart*AKB_CE_W+:AKB_CE_W]};
  assign pipe_cmt_target = pipe_p3_commit
      ? {pipe_target_p3[TGT_W+:TGT_W] & {TGT_W{pipe_cmt_pair}}, pipe_target_p3[0+:TGT_W]}
      : {{TGT_W{1'b0}}, pipe_park_target[pipe_park_hart*TGT_W+:TGT_W]};

endmodule
