// =============================================================================
// akb_hist_snap.v
// Snapshots of H_final for the snapshot groups
// =============================================================================

module akb_hist_snap #(
    parameter integer FTQ_DEPTH     = 48,
    parameter integer RS_DEPTH      = 36,
    parameter integer SNAP_INTERVAL = 8
) (
    input wire clk,

    // Commit lanes, with H_final as it stands before each lane's block
    input wire [                   1:0] hist_wr_valid,
    input wire [                  11:0] hist_wr_idx,
    input wire [2*(48+RS_DEPTH*22)-1:0] hist_wr_hist,
    input wire [           2*64*10-1:0] hist_wr_cnt,

    // Group of each hart's redirect, the offset in the group is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                  11:0] hist_rd_idx,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [2*(48+RS_DEPTH*22)-1:0] hist_rd_hist,
    output wire [           2*64*10-1:0] hist_rd_cnt
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "akb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam integer HST_W = AKB_GHIST_W + AKB_PATH_W + RS_DEPTH * AKB_RS_ENTRY_W;
  localparam integer CNT_ALL = AKB_LOOP_CNT_ALL;
  localparam integer IDX_W = AKB_FTQ_IDX_W;
  localparam integer NSNAP = FTQ_DEPTH / SNAP_INTERVAL;
  localparam integer SNAP_SHIFT = $clog2(SNAP_INTERVAL);
  localparam integer SEL_W = IDX_W - SNAP_SHIFT;
  localparam [IDX_W-1:0] SNAP_LOW = SNAP_INTERVAL[IDX_W-1:0] - 1'b1;

  // ==========================================================================
  // Write lanes
  // ==========================================================================

  wire [1:0] hist_we;
  wire [2*SEL_W-1:0] hist_wsel;

  genvar lane;
  generate
    for (lane = 0; lane < AKB_LANES; lane = lane + 1) begin : g_wr
      wire [IDX_W-1:0] hist_idx = hist_wr_idx[lane*IDX_W+:IDX_W];
      assign hist_we[lane] = hist_wr_valid[lane] & ((hist_idx & SNAP_LOW) == {IDX_W{1'b0}});
      assign hist_wsel[lane*SEL_W+:SEL_W] = hist_idx[IDX_W-1:SNAP_SHIFT];
    end
  endgenerate

  // ==========================================================================
  // Storage
  // ==========================================================================

  reg [  NSNAP*HST_W-1:0] hist_snap_q;
  reg [NSNAP*CNT_ALL-1:0] hist_snap_cnt_q;

  // Lane 1 is written second, as its block commits after lane 0's. The two
  // lanes meet one snapshot only when the interval is one.
  genvar snap;
  generate
    for (snap = 0; snap < NSNAP; snap = snap + 1) begin : g_snap
      wire hist_hit0 = hist_we[0] & (hist_wsel[0+:SEL_W] == snap);
      wire hist_hit1 = hist_we[1] & (hist_wsel[SEL_W+:SEL_W] == snap);

      // Snapshots are storage and are not reset
      always @(posedge clk) begin
        if (hist_hit1) begin
          hist_snap_q[snap*HST_W+:HST_W]         <= hist_wr_hist[HST_W+:HST_W];
          hist_snap_cnt_q[snap*CNT_ALL+:CNT_ALL] <= hist_wr_cnt[CNT_ALL+:CNT_ALL];
        end else if (hist_hit0) begin
          hist_snap_q[snap*HST_W+:HST_W]         <= hist_wr_hist[0+:HST_W];
          hist_snap_cnt_q[snap*CNT_ALL+:CNT_ALL] <= hist_wr_cnt[0+:CNT_ALL];
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Read per hart
  // ==========================================================================

  genvar hart;
  generate
    for (hart = 0; hart < AKB_HARTS; hart = hart + 1) begin : g_rd
      wire [SEL_W-1:0] hist_rsel = hist_rd_idx[hart*IDX_W+SNAP_SHIFT+:SEL_W];

      // AND-OR mux, zero for an index past the last snapshot
      reg [HST_W-1:0] hist_rd;
      reg [CNT_ALL-1:0] hist_rd_c;
      integer snap_idx;
      always @(*) begin
        hist_rd   = {HST_W{1'b0}};
        hist_rd_c = {CNT_ALL{1'b0}};
        for (snap_idx = 0; snap_idx < NSNAP; snap_idx = snap_idx + 1) begin
          if ({{(32 - SEL_W) {1'b0}}, hist_rsel} == snap_idx) begin
            hist_rd   = hist_rd | hist_snap_q[snap_idx*HST_W+:HST_W];
            hist_rd_c = hist_rd_c | hist_snap_cnt_q[snap_idx*CNT_ALL+:CNT_ALL];
          end
        end
      end

      assign hist_rd_hist[hart*HST_W+:HST_W] = hist_rd;
      assign hist_rd_cnt[hart*CNT_ALL+:CNT_ALL] = hist_rd_c;
    end
  endgenerate

endmodule
