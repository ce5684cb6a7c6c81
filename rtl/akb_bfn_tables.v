// =============================================================================
// akb_bfn_tables.v
// Status and weight RAMs with training and sweep ports
// =============================================================================

module akb_bfn_tables #(
    parameter integer RS_DEPTH = 36
) (
    input wire clk_tables,
    input wire rst_n,
    input wire ctl_sweep,
    input wire [6:0] ctl_sweep_row,
    input wire [1:0] bfn_half_read_p0,
    input wire [13:0] bfn_half_row_p0,
    input wire [1:0] bfn_read_p1,
    input wire [1:0] bfn_half_p1,
    input wire [31:0] bfn_half_from_p1,
    input wire [13:0] bfn_half_w2d_p1,
    input wire [RS_DEPTH*6-1:0] bfn_w1d_word_p1,
    input wire trn_bfn_rd0_valid,
    input wire [1:0] trn_bfn_bst_rvalid,
    input wire [15:0] trn_bfn_bst_row,
    input wire trn_bfn_rd1_valid,
    input wire [1:0] trn_bfn_w2d_rvalid,
    input wire [15:0] trn_bfn_w2d_row,
    input wire [RS_DEPTH*6-1:0] trn_bfn_w1d_word,
    input wire [1:0] trn_bfn_bst_we,
    input wire [15:0] trn_bfn_bst_wrow,
    input wire [63:0] trn_bfn_bst_wdata,
    input wire [63:0] trn_bfn_bst_wmask,
    input wire [1:0] trn_bfn_w2d_we,
    input wire [15:0] trn_bfn_w2d_wrow,
    input wire [335:0] trn_bfn_w2d_wdata,
    input wire [RS_DEPTH-1:0] trn_bfn_w1d_we,
    input wire [RS_DEPTH*6-1:0] trn_bfn_w1d_wword,
    input wire [RS_DEPTH*56-1:0] trn_bfn_w1d_wdata,
    input wire [RS_DEPTH*4-1:0] trn_bfn_w1d_wmask,
    output wire bfn_wread_p1,
    output wire [1:0] bfn_neural_p1,
    output wire [63:0] bfn_bst_rdata_p1,
    output wire bfn_rd0_grant,
    output wire bfn_rd1_grant,
    output wire [63:0] bfn_bst_rdata_tr,
    output wire [335:0] bfn_w2d_rdata_tr,
    output wire [335:0] bfn_w2d_half_rdata,
    output wire [RS_DEPTH*56-1:0] bfn_w1d_rdata
);

  // Shared definitions, not all of which are used here
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "akb_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HALVES = 2;
  localparam integer OFFSETS = AKB_BST_ROW_BITS / 2;
  localparam integer BST_WORDS = AKB_BST_ROWS / 4;
  localparam integer BST_HALF_ROW_W = AKB_BST_ROW_W - 1;
  localparam integer BST_WORD_W = AKB_BST_ROW_W - 2;
  localparam integer BST_WORD_BITS = 2 * AKB_BST_ROW_BITS;
  localparam integer W2D_WORDS = AKB_W2D_ROWS / 2;
  localparam integer W2D_WORD_W = AKB_W2D_ROW_W - 1;
  localparam integer W1D_WORDS = AKB_W1D_ROWS / 4;
  localparam integer W1D_ROWS_PER_WORD = 4;
  localparam integer W1D_WORD_BITS = W1D_ROWS_PER_WORD * AKB_W1D_ROW_BITS;

  // ---------------------------------------------------------------------------
  // Read grants
  // ---------------------------------------------------------------------------
  // Prediction wins every RAM it reads. A training read is granted only when
  // none of the RAMs it needs is read for prediction in that cycle. Every
  // weight job reads all 1D banks, which every prediction weight read uses, so
  // the weight grant reduces to the absence of a P1 weight read.

  reg [HALVES-1:0] bfn_job_bst_half;
  reg [HALVES-1:0] bfn_job_w2d_half;
  integer lane;
  integer half;

  always @* begin
    bfn_job_bst_half = {HALVES{1'b0}};
    bfn_job_w2d_half = {HALVES{1'b0}};
    for (lane = 0; lane < AKB_LANES; lane = lane + 1) begin
      for (half = 0; half < HALVES; half = half + 1) begin
        if (trn_bfn_bst_rvalid[lane] && (trn_bfn_bst_row[lane*AKB_BST_ROW_W] == half[0])) begin
          bfn_job_bst_half[half] = 1'b1;
        end
        if (trn_bfn_w2d_rvalid[lane] && (trn_bfn_w2d_row[lane*AKB_W2D_ROW_W] == half[0])) begin
          bfn_job_w2d_half[half] = 1'b1;
        end
      end
    end
  end

  assign bfn_rd0_grant = trn_bfn_rd0_valid & ~ctl_sweep & ~|(bfn_job_bst_half & bfn_half_read_p0);
  assign bfn_rd1_grant = trn_bfn_rd1_valid & ~ctl_sweep & ~bfn_wread_p1;

  // The weight RAMs are enabled for a training request whatever the decision,
  // because the decision only picks the address.
  wire bfn_rd1_ask = trn_bfn_rd1_valid & ~ctl_sweep;

  // Half of each job lane, for its read data
  reg [AKB_LANES-1:0] bfn_tr_bst_half_q;
  reg [AKB_LANES-1:0] bfn_tr_w2d_half_q;

  always @(posedge clk_tables or negedge rst_n) begin
    if (!rst_n) begin
      bfn_tr_bst_half_q <= {AKB_LANES{1'b0}};
      bfn_tr_w2d_half_q <= {AKB_LANES{1'b0}};
    end else begin
      if (bfn_rd0_grant) begin
        bfn_tr_bst_half_q <= {trn_bfn_bst_row[AKB_BST_ROW_W], trn_bfn_bst_row[0]};
      end
      if (bfn_rd1_grant) begin
        bfn_tr_w2d_half_q <= {trn_bfn_w2d_row[AKB_W2D_ROW_W], trn_bfn_w2d_row[0]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Branch status table, one RAM per half
  // ---------------------------------------------------------------------------

  wire [HALVES*BST_WORD_BITS-1:0] bfn_bst_word_rdata;
  wire [HALVES-1:0] bfn_half_usable;
  reg [HALVES-1:0] bfn_bst_sel_q;

  genvar half_id;

  generate
    for (half_id = 0; half_id < HALVES; half_id = half_id + 1) begin : g_bst
      localparam [0:0] HALF_BIT = half_id;

      wire bfn_job_lane = trn_bfn_bst_rvalid[1] & (trn_bfn_bst_row[AKB_BST_ROW_W] == HALF_BIT);
      wire [BST_HALF_ROW_W-1:0] bfn_job_row =
          trn_bfn_bst_row[bfn_job_lane*AKB_BST_ROW_W+1+:BST_HALF_ROW_W];
      wire [BST_HALF_ROW_W-1:0] bfn_pred_row =
          bfn_half_row_p0[half_id*BST_HALF_ROW_W+:BST_HALF_ROW_W];
      wire bfn_pred = bfn_half_read_p0[half_id];
      wire bfn_ren = bfn_pred | (bfn_rd0_grant & bfn_job_bst_half[half_id]);
      wire [BST_HALF_ROW_W-1:0] bfn_raddr = bfn_pred ? bfn_pred_row : bfn_job_row;

      wire [AKB_LANES-1:0] bfn_write_here = {
        trn_bfn_bst_wrow[AKB_BST_ROW_W] == HALF_BIT, trn_bfn_bst_wrow[0] == HALF_BIT
      };
      wire bfn_wlane = trn_bfn_bst_we[1] & bfn_write_here[1];
      wire bfn_train_we = |(trn_bfn_bst_we & bfn_write_here);
      wire [BST_HALF_ROW_W-1:0] bfn_wrow =
          trn_bfn_bst_wrow[bfn_wlane*AKB_BST_ROW_W+1+:BST_HALF_ROW_W];
      wire [AKB_BST_ROW_BITS-1:0] bfn_row_wdata =
          trn_bfn_bst_wdata[bfn_wlane*AKB_BST_ROW_BITS+:AKB_BST_ROW_BITS];
      wire [AKB_BST_ROW_BITS-1:0] bfn_row_wmask =
          trn_bfn_bst_wmask[bfn_wlane*AKB_BST_ROW_BITS+:AKB_BST_ROW_BITS];
      wire [BST_WORD_BITS-1:0] bfn_wmask = bfn_wrow[0] ?
          {bfn_row_wmask, {AKB_BST_ROW_BITS{1'b0}}} : {{AKB_BST_ROW_BITS{1'b0}}, bfn_row_wmask};

      // Row of the word read last, for prediction and training alike
      always @(posedge clk_tables or negedge rst_n) begin
        if (!rst_n) begin
          bfn_bst_sel_q[half_id] <= 1'b0;
        end else if (bfn_ren) begin
          bfn_bst_sel_q[half_id] <= bfn_raddr[0];
        end
      end

      wire [BST_WORD_BITS-1:0] bfn_unused_held;

      akb_ram_1r1w #(
          .DEPTH (BST_WORDS),
          .WIDTH (BST_WORD_BITS),
          .ADDR_W(BST_WORD_W),
          .PACKED(1)
      ) u_bst (
          .clk           (clk_tables),
          .ram_ren       (bfn_ren),
          .ram_raddr     (bfn_raddr[BST_HALF_ROW_W-1:1]),
          .ram_late_ren  (1'b0),
          .ram_late_raddr({BST_WORD_W{1'b0}}),
          .ram_rdata     (bfn_bst_word_rdata[half_id*BST_WORD_BITS+:BST_WORD_BITS]),
          .ram_held_rdata(bfn_unused_held),
          .ram_wen       (ctl_sweep | bfn_train_we),
          .ram_waddr     (ctl_sweep ? ctl_sweep_row[BST_WORD_W-1:0] : bfn_wrow[BST_HALF_ROW_W-1:1]),
          .ram_wdata     (ctl_sweep ? {BST_WORD_BITS{1'b0}} : {2{bfn_row_wdata}}),
          .ram_wmask     (ctl_sweep ? {BST_WORD_BITS{1'b1}} : bfn_wmask)
      );

      // Both rows of the word are searched before the row select, so that
      // the select is the last gate ahead of the weight read enables.
      reg [1:0] bfn_row_usable;
      integer row;
      integer offset;

      always @* begin
        bfn_row_usable = 2'b00;
        for (row = 0; row < 2; row = row + 1) begin
          for (offset = 0; offset < OFFSETS; offset = offset + 1) begin
            if (bfn_half_from_p1[half_id*OFFSETS+offset] &&
                (bfn_bst_word_rdata[half_id*BST_WORD_BITS+row*AKB_BST_ROW_BITS+2*offset+:2] ==
                 AKB_ST_NON_BIASED)) begin
              bfn_row_usable[row] = 1'b1;
            end
          end
        end
      end

      assign bfn_half_usable[half_id] = bfn_row_usable[bfn_bst_sel_q[half_id]];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Status rows of the P1 blocks and of the job lanes
  // ---------------------------------------------------------------------------

  genvar lane_id;

  generate
    for (lane_id = 0; lane_id < AKB_LANES; lane_id = lane_id + 1) begin : g_lane_row
      wire bfn_pred_half = bfn_half_p1[lane_id];
      wire bfn_job_half = bfn_tr_bst_half_q[lane_id];
      wire [BST_WORD_BITS-1:0] bfn_pred_word =
          bfn_bst_word_rdata[bfn_pred_half*BST_WORD_BITS+:BST_WORD_BITS];
      wire [BST_WORD_BITS-1:0] bfn_job_word =
          bfn_bst_word_rdata[bfn_job_half*BST_WORD_BITS+:BST_WORD_BITS];

      assign bfn_bst_rdata_p1[lane_id*AKB_BST_ROW_BITS+:AKB_BST_ROW_BITS] =
          bfn_pred_word[bfn_bst_sel_q[bfn_pred_half]*AKB_BST_ROW_BITS+:AKB_BST_ROW_BITS];
      assign bfn_bst_rdata_tr[lane_id*AKB_BST_ROW_BITS+:AKB_BST_ROW_BITS] =
          bfn_job_word[bfn_bst_sel_q[bfn_job_half]*AKB_BST_ROW_BITS+:AKB_BST_ROW_BITS];

      assign bfn_neural_p1[lane_id] = bfn_read_p1[lane_id] & bfn_half_usable[bfn_pred_half];
    end
  endgenerate

  assign bfn_wread_p1 = |bfn_neural_p1;

  // ---------------------------------------------------------------------------
  // 2D weights, one RAM per half
  // ---------------------------------------------------------------------------

  generate
    for (half_id = 0; half_id < HALVES; half_id = half_id + 1) begin : g_w2d
      localparam [0:0] HALF_BIT = half_id;

      wire [AKB_LANES-1:0] bfn_read_here = {bfn_half_p1[1] == HALF_BIT, bfn_half_p1[0] == HALF_BIT};
      wire bfn_pred = |(bfn_neural_p1 & bfn_read_here);
      wire bfn_job_lane = trn_bfn_w2d_rvalid[1] & (trn_bfn_w2d_row[AKB_W2D_ROW_W] == HALF_BIT);
      wire [W2D_WORD_W-1:0] bfn_job_row = trn_bfn_w2d_row[bfn_job_lane*AKB_W2D_ROW_W+1+:W2D_WORD_W];
      wire bfn_ren = bfn_pred | (bfn_rd1_ask & bfn_job_w2d_half[half_id]);
      wire [W2D_WORD_W-1:0] bfn_raddr = bfn_pred ?
          bfn_half_w2d_p1[half_id*W2D_WORD_W+:W2D_WORD_W] : bfn_job_row;

      wire [AKB_LANES-1:0] bfn_write_here = {
        trn_bfn_w2d_wrow[AKB_W2D_ROW_W] == HALF_BIT, trn_bfn_w2d_wrow[0] == HALF_BIT
      };
      wire bfn_wlane = trn_bfn_w2d_we[1] & bfn_write_here[1];
      wire bfn_train_we = |(trn_bfn_w2d_we & bfn_write_here);
      wire [W2D_WORD_W-1:0] bfn_wrow = trn_bfn_w2d_wrow[bfn_wlane*AKB_W2D_ROW_W+1+:W2D_WORD_W];
      wire [AKB_W2D_ROW_BITS-1:0] bfn_wdata =
          trn_bfn_w2d_wdata[bfn_wlane*AKB_W2D_ROW_BITS+:AKB_W2D_ROW_BITS];

      wire [AKB_W2D_ROW_BITS-1:0] bfn_unused_held;

      akb_ram_1r1w #(
          .DEPTH (W2D_WORDS),
          .WIDTH (AKB_W2D_ROW_BITS),
          .ADDR_W(W2D_WORD_W)
      ) u_w2d (
          .clk           (clk_tables),
          .ram_ren       (bfn_ren),
          .ram_raddr     (bfn_raddr),
          .ram_late_ren  (1'b0),
          .ram_late_raddr({W2D_WORD_W{1'b0}}),
          .ram_rdata     (bfn_w2d_half_rdata[half_id*AKB_W2D_ROW_BITS+:AKB_W2D_ROW_BITS]),
          .ram_held_rdata(bfn_unused_held),
          .ram_wen       (ctl_sweep | bfn_train_we),
          .ram_waddr     (ctl_sweep ? ctl_sweep_row[W2D_WORD_W-1:0] : bfn_wrow),
          .ram_wdata     (ctl_sweep ? {AKB_W2D_ROW_BITS{1'b0}} : bfn_wdata),
          .ram_wmask     ({AKB_W2D_ROW_BITS{1'b1}})
      );
    end

    for (lane_id = 0; lane_id < AKB_LANES; lane_id = lane_id + 1) begin : g_lane_w2d
      assign bfn_w2d_rdata_tr[lane_id*AKB_W2D_ROW_BITS+:AKB_W2D_ROW_BITS] =
          bfn_w2d_half_rdata[bfn_tr_w2d_half_q[lane_id]*AKB_W2D_ROW_BITS+:AKB_W2D_ROW_BITS];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // 1D weight banks, one word per bank per pair
  // ---------------------------------------------------------------------------
  // Each bank is one register file read as a whole word of four bank rows, so
  // that both blocks of a pair take their own row of the word.

  genvar bank;
  genvar row_id;

  generate
    for (bank = 0; bank < RS_DEPTH; bank = bank + 1) begin : g_w1d
      wire [AKB_W1D_WORD_W-1:0] bfn_raddr = bfn_wread_p1 ?
          bfn_w1d_word_p1[bank*AKB_W1D_WORD_W+:AKB_W1D_WORD_W] :
          trn_bfn_w1d_word[bank*AKB_W1D_WORD_W+:AKB_W1D_WORD_W];
      wire [AKB_W1D_WORD_W-1:0] bfn_waddr = ctl_sweep ?
          ctl_sweep_row[AKB_W1D_WORD_W-1:0] :
          trn_bfn_w1d_wword[bank*AKB_W1D_WORD_W+:AKB_W1D_WORD_W];
      wire [W1D_WORD_BITS-1:0] bfn_wdata = ctl_sweep ?
          {W1D_WORD_BITS{1'b0}} : trn_bfn_w1d_wdata[bank*W1D_WORD_BITS+:W1D_WORD_BITS];
      wire [W1D_WORD_BITS-1:0] bfn_row_mask;

      for (row_id = 0; row_id < W1D_ROWS_PER_WORD; row_id = row_id + 1) begin : g_mask
        assign bfn_row_mask[row_id*AKB_W1D_ROW_BITS+:AKB_W1D_ROW_BITS] = {AKB_W1D_ROW_BITS{
          trn_bfn_w1d_wmask[bank*W1D_ROWS_PER_WORD+row_id]
        }};
      end

      wire [W1D_WORD_BITS-1:0] bfn_unused_held;

      akb_ram_1r1w #(
          .DEPTH (W1D_WORDS),
          .WIDTH (W1D_WORD_BITS),
          .ADDR_W(AKB_W1D_WORD_W),
          .PACKED(1)
      ) u_w1d (
          .clk           (clk_tables),
          .ram_ren       (bfn_wread_p1 | bfn_rd1_ask),
          .ram_raddr     (bfn_raddr),
          .ram_late_ren  (1'b0),
          .ram_late_raddr({AKB_W1D_WORD_W{1'b0}}),
          .ram_rdata     (bfn_w1d_rdata[bank*W1D_WORD_BITS+:W1D_WORD_BITS]),
          .ram_held_rdata(bfn_unused_held),
          .ram_wen       (ctl_sweep | trn_bfn_w1d_we[bank]),
          .ram_waddr     (bfn_waddr),
          .ram_wdata     (bfn_wdata),
          .ram_wmask     (ctl_sweep ? {W1D_WORD_BITS{1'b1}} : bfn_row_mask)
      );
    end
  endgenerate

endmodule
