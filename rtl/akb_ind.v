// =============================================================================
// akb_ind.v
// 512-entry tagged indirect target predictor
// =============================================================================

module akb_ind (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [31:0] ctl_key0,
    input  wire [31:0] ctl_key1,
    input  wire        ctl_sweep,
    input  wire [ 7:0] ctl_sweep_row,
    input  wire        pipe_valid_p1,
    input  wire        pipe_hart_p1,
    input  wire [46:0] pipe_pc_p1,
    input  wire        pipe_blank_p1,
    input  wire [31:0] hist_path_p1,
    input  wire [46:0] pipe_pc_p2,
    /* verilator lint_off UNUSEDSIGNAL */
    // The predicted target takes only the upper PC bits of the block
    input  wire [46:0] pipe_pc_p3,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        trn_ind_valid,
    input  wire [ 8:0] trn_ind_idx,
    input  wire [33:0] trn_ind_entry,
    output wire        ind_hit_p3,
    output wire [33:0] ind_entry_p3,
    output wire [46:0] ind_target_p3,
    output wire        ind_wr_ready
);

  // The shared files hold names for every unit, and a hash uses only some bits
  // of its arguments
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "akb_defs.vh"
  `include "akb_hash.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RAMS = 2;
  localparam integer ROW_W = AKB_IND_IDX_W - 1;
  localparam integer ROWS = AKB_IND_ENTRIES / RAMS;
  localparam integer ENTRY_W = AKB_IND_ENTRY_W;

  genvar r;

  // ===========================================================================
  // P1 read
  // ===========================================================================
  wire ind_rd_p1 = pipe_valid_p1 & ~pipe_blank_p1 & ~ctl_sweep;

  wire [AKB_IND_IDX_W-1:0] ind_idx0_p1 = akb_ind_idx(pipe_pc_p1, hist_path_p1, ctl_key0, 1'b0);
  wire [AKB_IND_IDX_W-1:0] ind_idx1_p1 = akb_ind_idx(pipe_pc_p1, hist_path_p1, ctl_key1, 1'b1);
  wire [AKB_IND_IDX_W-1:0] ind_idx_p1 = pipe_hart_p1 ? ind_idx1_p1 : ind_idx0_p1;

  // ===========================================================================
  // Training write
  // ===========================================================================
  wire ind_wr_go_tr;

  // A write waits only for a P1 read of its own RAM
  assign ind_wr_ready = ~(ind_rd_p1 & (ind_idx_p1[ROW_W] == trn_ind_idx[ROW_W])) & ~ctl_sweep;
  assign ind_wr_go_tr = trn_ind_valid & ind_wr_ready;

  // ===========================================================================
  // RAM ports
  // ===========================================================================
  wire [ROW_W-1:0] ind_wr_row_tr = ctl_sweep ? ctl_sweep_row : trn_ind_idx[ROW_W-1:0];
  wire [ENTRY_W-1:0] ind_ram_wdata = ctl_sweep ? {ENTRY_W{1'b0}} : trn_ind_entry;
  wire [RAMS-1:0] ind_ram_en;
  wire [RAMS-1:0] ind_ram_we;
  wire [RAMS*ENTRY_W-1:0] ind_ram_rdata;

  generate
    for (r = 0; r < RAMS; r = r + 1) begin : g_ram
      localparam [0:0] HALF = r;

      wire ind_rd_half_p1 = ind_rd_p1 & (ind_idx_p1[ROW_W] == HALF);
      wire ind_wr_half_tr = ind_wr_go_tr & (trn_ind_idx[ROW_W] == HALF);
      wire [ROW_W-1:0] ind_ram_addr = ind_rd_half_p1 ? ind_idx_p1[ROW_W-1:0] : ind_wr_row_tr;
      assign ind_ram_we[r] = ctl_sweep | ind_wr_half_tr;
      assign ind_ram_en[r] = ctl_sweep | ind_rd_half_p1 | ind_wr_half_tr;

      akb_ram_sp #(
          .DEPTH (ROWS),
          .WIDTH (ENTRY_W),
          .ADDR_W(ROW_W)
      ) u_ram (
          .clk      (clk),
          .ram_en   (ind_ram_en[r]),
          .ram_we   (ind_ram_we[r]),
          .ram_addr (ind_ram_addr),
          .ram_wdata(ind_ram_wdata),
          .ram_rdata(ind_ram_rdata[r*ENTRY_W+:ENTRY_W])
      );
    end
  endgenerate

  // ===========================================================================
  // P2 tag compare
  // ===========================================================================
  reg ind_rd_p2;
  reg ind_hart_p2;
  reg ind_half_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ind_rd_p2   <= 1'b0;
      ind_hart_p2 <= 1'b0;
      ind_half_p2 <= 1'b0;
    end else begin
      ind_rd_p2   <= ind_rd_p1;
      ind_hart_p2 <= pipe_hart_p1;
      ind_half_p2 <= ind_idx_p1[ROW_W];
    end
  end

  wire [ENTRY_W-1:0] ind_entry_p2 = ind_half_p2 ? ind_ram_rdata[ENTRY_W+:ENTRY_W]
                                                : ind_ram_rdata[0+:ENTRY_W];

  wire [AKB_IND_TAG_W-1:0] ind_tag0_p2 = akb_ind_tag(pipe_pc_p2, ctl_key0, 1'b0);
  wire [AKB_IND_TAG_W-1:0] ind_tag1_p2 = akb_ind_tag(pipe_pc_p2, ctl_key1, 1'b1);
  wire [AKB_IND_TAG_W-1:0] ind_tag_p2 = ind_hart_p2 ? ind_tag1_p2 : ind_tag0_p2;

  wire ind_hit_p2 = ind_rd_p2 & (ind_entry_p2[AKB_IE_TAG_LSB+:AKB_IND_TAG_W] == ind_tag_p2);

  // ===========================================================================
  // P3 outputs
  // ===========================================================================
  reg ind_hit_p3_q;
  reg [ENTRY_W-1:0] ind_entry_p3_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ind_hit_p3_q <= 1'b0;
    end else begin
      ind_hit_p3_q <= ind_hit_p2;
    end
  end

  always @(posedge clk) begin
    ind_entry_p3_q <= ind_entry_p2;
  end

  assign ind_hit_p3 = ind_hit_p3_q;
  assign ind_entry_p3 = ind_entry_p3_q;
  assign ind_target_p3 = {
    pipe_pc_p3[AKB_PC_W-1:AKB_IND_TGT_W], ind_entry_p3_q[AKB_IE_TGT_LSB+:AKB_IND_TGT_W]
  };

endmodule
