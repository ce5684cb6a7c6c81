// =============================================================================
// akb_bfn_tables.v
// Status and weight RAMs with training and sweep ports
// =============================================================================

module akb_bfn_tables #(
    parameter integer RS_DEPTH = 36
) (
    input  wire                   clk_tables,
    input  wire                   rst_n,
    input  wire                   ctl_sweep,
    input  wire [            7:0] ctl_sweep_row,
    input  wire                   bfn_read_p0,
    input  wire [            7:0] bfn_bst_row_p0,
    input  wire                   bfn_read_p1,
    input  wire [           15:0] bfn_from_p1,
    input  wire [            7:0] bfn_w2d_row_p1,
    input  wire [ RS_DEPTH*8-1:0] bfn_w1d_row_p1,
    input  wire                   trn_bfn_rd0_valid,
    input  wire [            7:0] trn_bfn_bst_row,
    input  wire                   trn_bfn_rd1_valid,
    input  wire [            7:0] trn_bfn_w2d_row,
    input  wire [ RS_DEPTH*8-1:0] trn_bfn_w1d_row,
    input  wire                   trn_bfn_bst_we,
    input  wire [            7:0] trn_bfn_bst_wrow,
    input  wire [           31:0] trn_bfn_bst_wdata,
    input  wire [           31:0] trn_bfn_bst_wmask,
    input  wire                   trn_bfn_w2d_we,
    input  wire [            7:0] trn_bfn_w2d_wrow,
    input  wire [          167:0] trn_bfn_w2d_wdata,
    input  wire [   RS_DEPTH-1:0] trn_bfn_w1d_we,
    input  wire [ RS_DEPTH*8-1:0] trn_bfn_w1d_wrow,
    input  wire [RS_DEPTH*14-1:0] trn_bfn_w1d_wdata,
    output wire                   bfn_wread_p1,
    output wire                   bfn_rd0_grant,
    output wire                   bfn_rd1_grant,
    output wire [           31:0] bfn_bst_rdata,
    output wire [          167:0] bfn_w2d_rdata,
    output wire [RS_DEPTH*14-1:0] bfn_w1d_rdata
);

  // Shared definitions, not all of which are used here
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "akb_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer OFFSETS = AKB_BST_ROW_BITS / 2;
  localparam integer BST_WORDS = AKB_BST_ROWS / 2;
  localparam integer BST_WORD_W = AKB_BST_ROW_W - 1;
  localparam integer BST_WORD_BITS = 2 * AKB_BST_ROW_BITS;

  // ---------------------------------------------------------------------------
  // Branch status table
  // ---------------------------------------------------------------------------

  wire                        bfn_rd0_en = bfn_read_p0 | bfn_rd0_grant;
  wire [   AKB_BST_ROW_W-1:0] bfn_bst_raddr = bfn_read_p0 ? bfn_bst_row_p0 : trn_bfn_bst_row;
  wire [   AKB_BST_ROW_W-1:0] bfn_bst_waddr = ctl_sweep ? ctl_sweep_row : trn_bfn_bst_wrow;
  wire [   BST_WORD_BITS-1:0] bfn_bst_word_rdata;
  wire [   BST_WORD_BITS-1:0] bfn_bst_wdata;
  wire [   BST_WORD_BITS-1:0] bfn_bst_wmask;
  wire [AKB_BST_ROW_BITS-1:0] bfn_bst_row_mask;
  reg                         bfn_bst_half_q;

  assign bfn_bst_row_mask = ctl_sweep ? {AKB_BST_ROW_BITS{1'b1}} : trn_bfn_bst_wmask;
  assign bfn_bst_wdata = ctl_sweep ? {BST_WORD_BITS{1'b0}} : {2{trn_bfn_bst_wdata}};
  assign bfn_bst_wmask = bfn_bst_waddr[0] ? {bfn_bst_row_mask, {AKB_BST_ROW_BITS{1'b0}}} :
                                            {{AKB_BST_ROW_BITS{1'b0}}, bfn_bst_row_mask};

  // Half select of the word read last, for prediction and training alike
  always @(posedge clk_tables or negedge rst_n) begin
    if (!rst_n) begin
      bfn_bst_half_q <= 1'b0;
    end else if (bfn_rd0_en) begin
      bfn_bst_half_q <= bfn_bst_raddr[0];
    end
  end

  akb_ram_1r1w #(
      .DEPTH (BST_WORDS),
      .WIDTH (BST_WORD_BITS),
      .ADDR_W(BST_WORD_W)
  ) u_bst (
      .clk      (clk_tables),
      .ram_ren  (bfn_rd0_en),
      .ram_raddr(bfn_bst_raddr[AKB_BST_ROW_W-1:1]),
      .ram_rdata(bfn_bst_word_rdata),
      .ram_wen  (ctl_sweep | trn_bfn_bst_we),
      .ram_waddr(bfn_bst_waddr[AKB_BST_ROW_W-1:1]),
      .ram_wdata(bfn_bst_wdata),
      .ram_wmask(bfn_bst_wmask)
  );

  assign bfn_bst_rdata = bfn_bst_half_q ? bfn_bst_word_rdata[BST_WORD_BITS-1:AKB_BST_ROW_BITS] :
                                          bfn_bst_word_rdata[AKB_BST_ROW_BITS-1:0];

  // ---------------------------------------------------------------------------
  // Weight read decision
  // ---------------------------------------------------------------------------
  // Both halves of the status word are searched before the half select, so
  // that the select is the last gate ahead of the weight read enables.

  reg [1:0] bfn_half_usable;
  integer   offset;
  integer   half;

  always @* begin
    bfn_half_usable = 2'b00;
    for (half = 0; half < 2; half = half + 1) begin
      for (offset = 0; offset < OFFSETS; offset = offset + 1) begin
        if (bfn_from_p1[offset] &&
            (bfn_bst_word_rdata[half*AKB_BST_ROW_BITS+2*offset+:2] == AKB_ST_NON_BIASED)) begin
          bfn_half_usable[half] = 1'b1;
        end
      end
    end
  end

  assign bfn_wread_p1 = bfn_read_p1 & bfn_half_usable[bfn_bst_half_q];

  // ---------------------------------------------------------------------------
  // Read grants
  // ---------------------------------------------------------------------------
  // Prediction owns both read ports. Training gets the status port in a cycle
  // without a P0 status read and the weight port in a cycle without a P1
  // weight read. The weight port is enabled for a training request whatever
  // the decision, because the decision only picks the address.

  assign bfn_rd0_grant = trn_bfn_rd0_valid & ~bfn_read_p0 & ~ctl_sweep;
  assign bfn_rd1_grant = trn_bfn_rd1_valid & ~bfn_wread_p1 & ~ctl_sweep;

  wire bfn_rd1_en = bfn_wread_p1 | (trn_bfn_rd1_valid & ~ctl_sweep);

  // ---------------------------------------------------------------------------
  // 2D weights
  // ---------------------------------------------------------------------------

  akb_ram_1r1w #(
      .DEPTH (AKB_W2D_ROWS),
      .WIDTH (AKB_W2D_ROW_BITS),
      .ADDR_W(AKB_W2D_ROW_W)
  ) u_w2d (
      .clk      (clk_tables),
      .ram_ren  (bfn_rd1_en),
      .ram_raddr(bfn_wread_p1 ? bfn_w2d_row_p1 : trn_bfn_w2d_row),
      .ram_rdata(bfn_w2d_rdata),
      .ram_wen  (ctl_sweep | trn_bfn_w2d_we),
      .ram_waddr(ctl_sweep ? ctl_sweep_row : trn_bfn_w2d_wrow),
      .ram_wdata(ctl_sweep ? {AKB_W2D_ROW_BITS{1'b0}} : trn_bfn_w2d_wdata),
      .ram_wmask({AKB_W2D_ROW_BITS{1'b1}})
  );

  // ---------------------------------------------------------------------------
  // 1D weight banks, one per depth
  // ---------------------------------------------------------------------------
  // Each bank is packed four rows to a word of one register file. As flops the
  // 36 banks were about three quarters of the gates of the design.

  genvar bank;

  generate
    for (bank = 0; bank < RS_DEPTH; bank = bank + 1) begin : g_w1d
      wire [AKB_W1D_ROW_W-1:0] bfn_raddr = bfn_wread_p1 ?
          bfn_w1d_row_p1[bank*AKB_W1D_ROW_W+:AKB_W1D_ROW_W] :
          trn_bfn_w1d_row[bank*AKB_W1D_ROW_W+:AKB_W1D_ROW_W];
      wire [AKB_W1D_ROW_W-1:0] bfn_waddr = ctl_sweep ?
          ctl_sweep_row : trn_bfn_w1d_wrow[bank*AKB_W1D_ROW_W+:AKB_W1D_ROW_W];
      wire [AKB_W1D_ROW_BITS-1:0] bfn_wdata = ctl_sweep ?
          {AKB_W1D_ROW_BITS{1'b0}} : trn_bfn_w1d_wdata[bank*AKB_W1D_ROW_BITS+:AKB_W1D_ROW_BITS];

      akb_ram_1r1w #(
          .DEPTH (AKB_W1D_ROWS),
          .WIDTH (AKB_W1D_ROW_BITS),
          .ADDR_W(AKB_W1D_ROW_W),
          .PACKED(1)
      ) u_w1d (
          .clk      (clk_tables),
          .ram_ren  (bfn_rd1_en),
          .ram_raddr(bfn_raddr),
          .ram_rdata(bfn_w1d_rdata[bank*AKB_W1D_ROW_BITS+:AKB_W1D_ROW_BITS]),
          .ram_wen  (ctl_sweep | trn_bfn_w1d_we[bank]),
          .ram_waddr(bfn_waddr),
          .ram_wdata(bfn_wdata),
          .ram_wmask({AKB_W1D_ROW_BITS{1'b1}})
      );
    end
  endgenerate

endmodule
