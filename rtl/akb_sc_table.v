// =============================================================================
// akb_sc_table.v
// One statistical corrector table in two halves
// =============================================================================

module akb_sc_table #(
    parameter integer WIDTH = 12
) (
    input  wire               clk_tables,
    input  wire               rst_n,
    input  wire               ctl_sweep,
    input  wire [        6:0] ctl_sweep_row,
    input  wire               bfn_wread_p1,
    input  wire               bfn_rd1_grant,
    input  wire [        1:0] sc_pred_read_p1,
    input  wire [       13:0] sc_pred_word_p1,
    input  wire [        1:0] trn_sc_rvalid,
    input  wire [       15:0] trn_sc_row,
    input  wire [        1:0] trn_sc_we,
    input  wire [       15:0] trn_sc_wrow,
    input  wire [2*WIDTH-1:0] trn_sc_wdata,
    output wire [2*WIDTH-1:0] sc_half_rdata,
    output wire [2*WIDTH-1:0] sc_rdata_tr
);

  // Shared definitions, not all of which are used here
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "akb_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HALVES = 2;
  localparam integer WORD_W = AKB_SC_WORD_W;
  localparam integer ROW_W = AKB_SC_ROW_W;

  // ---------------------------------------------------------------------------
  // Training lanes by half
  // ---------------------------------------------------------------------------

  wire [AKB_LANES-1:0] sc_job_half = {trn_sc_row[ROW_W], trn_sc_row[0]};
  wire [AKB_LANES-1:0] sc_write_half = {trn_sc_wrow[ROW_W], trn_sc_wrow[0]};

  // Half of each job lane, for its read data
  reg  [AKB_LANES-1:0] sc_tr_half_q;

  always @(posedge clk_tables or negedge rst_n) begin
    if (!rst_n) begin
      sc_tr_half_q <= {AKB_LANES{1'b0}};
    end else if (bfn_rd1_grant) begin
      sc_tr_half_q <= sc_job_half;
    end
  end

  // ---------------------------------------------------------------------------
  // Halves
  // ---------------------------------------------------------------------------
  // The prediction rows arrive late in P1, so they take the late read of the
  // wrapper, which registers the row and reads the array in P2. Training
  // rows are read ahead of the data register, and training takes its data
  // from that register, to keep the array read out of its own cycle.

  wire [2*WIDTH-1:0] sc_half_held;

  genvar half;

  generate
    for (half = 0; half < HALVES; half = half + 1) begin : g_half
      localparam [0:0] HALF_BIT = half;

      wire [AKB_LANES-1:0] sc_job_here = trn_sc_rvalid & {
        sc_job_half[1] == HALF_BIT, sc_job_half[0] == HALF_BIT
      };
      wire sc_job_lane = sc_job_here[1];
      wire [WORD_W-1:0] sc_job_word = trn_sc_row[sc_job_lane*ROW_W+1+:WORD_W];
      wire [WORD_W-1:0] sc_pred_word = sc_pred_word_p1[half*WORD_W+:WORD_W];

      wire [AKB_LANES-1:0] sc_write_here = trn_sc_we & {
        sc_write_half[1] == HALF_BIT, sc_write_half[0] == HALF_BIT
      };
      wire sc_write_lane = sc_write_here[1];
      wire [WORD_W-1:0] sc_write_word = trn_sc_wrow[sc_write_lane*ROW_W+1+:WORD_W];
      wire [WIDTH-1:0] sc_write_data = trn_sc_wdata[sc_write_lane*WIDTH+:WIDTH];

      akb_ram_1r1w #(
          .DEPTH    (AKB_SC_HALF_ROWS),
          .WIDTH    (WIDTH),
          .ADDR_W   (WORD_W),
          .LATE_READ(1)
      ) u_ram (
          .clk           (clk_tables),
          .ram_ren       (bfn_rd1_grant & (|sc_job_here)),
          .ram_raddr     (sc_job_word),
          .ram_late_ren  (bfn_wread_p1 & sc_pred_read_p1[half]),
          .ram_late_raddr(sc_pred_word),
          .ram_rdata     (sc_half_rdata[half*WIDTH+:WIDTH]),
          .ram_held_rdata(sc_half_held[half*WIDTH+:WIDTH]),
          .ram_wen       (ctl_sweep | (|sc_write_here)),
          .ram_waddr     (ctl_sweep ? ctl_sweep_row : sc_write_word),
          .ram_wdata     (ctl_sweep ? {WIDTH{1'b0}} : sc_write_data),
          .ram_wmask     ({WIDTH{1'b1}})
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Training read data by lane
  // ---------------------------------------------------------------------------

  genvar lane;

  generate
    for (lane = 0; lane < AKB_LANES; lane = lane + 1) begin : g_lane_tr
      assign sc_rdata_tr[lane*WIDTH+:WIDTH] = sc_half_held[sc_tr_half_q[lane]*WIDTH+:WIDTH];
    end
  endgenerate

endmodule
