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
    input  wire [ 1:0] pipe_valid_p1,
    input  wire        pipe_hart_p1,
    input  wire [93:0] pipe_pc_p1,
    input  wire        pipe_blank_p1,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only slot 1 holds an indirect jump
    input  wire [ 3:0] pipe_slot_valid_p1,
    input  wire [11:0] pipe_slot_type_p1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [31:0] hist_path_p1,
    input  wire [ 1:0] pipe_valid_p2,
    input  wire [93:0] pipe_pc_p2,
    /* verilator lint_off UNUSEDSIGNAL */
    // The predicted target takes only the upper PC bits of the block
    input  wire [93:0] pipe_pc_p3,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        trn_ind_valid,
    input  wire [ 8:0] trn_ind_idx,
    input  wire [33:0] trn_ind_entry,
    output wire [ 1:0] ind_hit_p3,
    output wire [67:0] ind_entry_p3,
    output wire [93:0] ind_target_p3,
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

  localparam integer LANES = AKB_LANES;
  localparam integer HALVES = 2;
  localparam integer IDX_W = AKB_IND_IDX_W;
  localparam integer ROW_W = IDX_W - 1;
  localparam integer ROWS = AKB_IND_ENTRIES / HALVES;
  localparam integer ENTRY_W = AKB_IND_ENTRY_W;
  localparam integer PC_W = AKB_PC_W;
  localparam integer TAG_W = AKB_IND_TAG_W;
  localparam integer TGT_W = AKB_IND_TGT_W;

  genvar l;
  genvar h;

  // ===========================================================================
  // P1 index
  // ===========================================================================
  // Only a block whose slot 1 is a usable IJUMP or ICALL reads the table.
  // Both blocks index with the path before the pair.
  wire [LANES-1:0] ind_want_p1;
  wire [LANES*IDX_W-1:0] ind_idx_p1;

  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_index
      wire [PC_W-1:0] pc = pipe_pc_p1[l*PC_W+:PC_W];
      wire [IDX_W-1:0] idx0 = akb_ind_idx(pc, hist_path_p1, ctl_key0, 1'b0);
      wire [IDX_W-1:0] idx1 = akb_ind_idx(pc, hist_path_p1, ctl_key1, 1'b1);
      wire [2:0] s1_type = pipe_slot_type_p1[(2*l+1)*3+:3];
      wire indirect = (s1_type == AKB_BR_IJUMP) | (s1_type == AKB_BR_ICALL);

      assign ind_want_p1[l] = pipe_valid_p1[l] & ~pipe_blank_p1 & pipe_slot_valid_p1[2*l+1] & indirect;
      assign ind_idx_p1[l*IDX_W+:IDX_W] = pipe_hart_p1 ? idx1 : idx0;
    end
  endgenerate

  reg [LANES-1:0] ind_want_p2;
  reg [LANES*IDX_W-1:0] ind_idx_p2;
  reg ind_hart_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ind_want_p2 <= {LANES{1'b0}};
      ind_hart_p2 <= 1'b0;
    end else begin
      ind_want_p2 <= ind_want_p1;
      ind_hart_p2 <= pipe_hart_p1;
    end
  end

  always @(posedge clk) begin
    ind_idx_p2 <= ind_idx_p1;
  end

  // ===========================================================================
  // P2 read
  // ===========================================================================
  // The P2 stage valid drops blocks killed in earlier cycles. A kill in the
  // cycle of the read does not stop it, which keeps the late kills off the
  // RAM enables and off ind_wr_ready.
  wire [LANES-1:0] ind_rd_p2 = ind_want_p2 & pipe_valid_p2 & {LANES{~ctl_sweep}};
  wire [LANES-1:0] ind_half_p2 = {ind_idx_p2[IDX_W], ind_idx_p2[0]};
  wire [HALVES-1:0] ind_rd_half_p2;
  wire [HALVES*ROW_W-1:0] ind_rd_row_p2;

  generate
    for (h = 0; h < HALVES; h = h + 1) begin : g_rd_half
      localparam [0:0] HALF = h;
      wire lane0 = ind_rd_p2[0] & (ind_half_p2[0] == HALF);
      wire lane1 = ind_rd_p2[1] & (ind_half_p2[1] == HALF);

      assign ind_rd_half_p2[h] = lane0 | lane1;
      assign ind_rd_row_p2[h*ROW_W+:ROW_W] = lane0 ? ind_idx_p2[1+:ROW_W] : ind_idx_p2[IDX_W+1+:ROW_W];
    end
  endgenerate

  // The tag is hashed in P2, so that P3 holds only the compare behind the
  // RAM output
  wire [LANES*TAG_W-1:0] ind_tag_p2;

  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_tag
      wire [ PC_W-1:0] pc = pipe_pc_p2[l*PC_W+:PC_W];
      wire [TAG_W-1:0] tag0 = akb_ind_tag(pc, ctl_key0, 1'b0);
      wire [TAG_W-1:0] tag1 = akb_ind_tag(pc, ctl_key1, 1'b1);

      assign ind_tag_p2[l*TAG_W+:TAG_W] = ind_hart_p2 ? tag1 : tag0;
    end
  endgenerate

  // ===========================================================================
  // Training write
  // ===========================================================================
  wire ind_wr_half_tr = trn_ind_idx[0];
  wire ind_wr_go_tr;

  // A write waits only for a P2 read of its own RAM
  assign ind_wr_ready = ~ind_rd_half_p2[ind_wr_half_tr] & ~ctl_sweep;
  assign ind_wr_go_tr = trn_ind_valid & ind_wr_ready;

  // ===========================================================================
  // RAM ports
  // ===========================================================================
  wire [ROW_W-1:0] ind_wr_row_tr = ctl_sweep ? ctl_sweep_row : trn_ind_idx[IDX_W-1:1];
  wire [ENTRY_W-1:0] ind_ram_wdata = ctl_sweep ? {ENTRY_W{1'b0}} : trn_ind_entry;
  wire [HALVES-1:0] ind_ram_en;
  wire [HALVES-1:0] ind_ram_we;
  wire [HALVES*ENTRY_W-1:0] ind_ram_rdata;

  generate
    for (h = 0; h < HALVES; h = h + 1) begin : g_ram
      localparam [0:0] HALF = h;

      wire wr_here = ind_wr_go_tr & (ind_wr_half_tr == HALF);
      wire [ROW_W-1:0] addr = ind_rd_half_p2[h] ? ind_rd_row_p2[h*ROW_W+:ROW_W] : ind_wr_row_tr;
      assign ind_ram_we[h] = ctl_sweep | wr_here;
      assign ind_ram_en[h] = ctl_sweep | ind_rd_half_p2[h] | wr_here;

      akb_ram_sp #(
          .DEPTH (ROWS),
          .WIDTH (ENTRY_W),
          .ADDR_W(ROW_W)
      ) u_ram (
          .clk      (clk),
          .ram_en   (ind_ram_en[h]),
          .ram_we   (ind_ram_we[h]),
          .ram_addr (addr),
          .ram_wdata(ind_ram_wdata),
          .ram_rdata(ind_ram_rdata[h*ENTRY_W+:ENTRY_W])
      );
    end
  endgenerate

  // ===========================================================================
  // P3 tag compare
  // ===========================================================================
  reg [LANES-1:0] ind_rd_p3;
  reg [LANES-1:0] ind_half_p3;
  reg [LANES*TAG_W-1:0] ind_tag_p3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ind_rd_p3   <= {LANES{1'b0}};
      ind_half_p3 <= {LANES{1'b0}};
    end else begin
      ind_rd_p3   <= ind_rd_p2;
      ind_half_p3 <= ind_half_p2;
    end
  end

  always @(posedge clk) begin
    ind_tag_p3 <= ind_tag_p2;
  end

  // A block that read nothing reports a miss on an all-zero entry, so that
  // training never sees the stale output of a RAM read by another block.
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      wire [TAG_W-1:0] tag = ind_tag_p3[l*TAG_W+:TAG_W];
      wire [ENTRY_W-1:0] entry = {ENTRY_W{ind_rd_p3[l]}}
                               & ind_ram_rdata[ind_half_p3[l]*ENTRY_W+:ENTRY_W];

      assign ind_hit_p3[l] = ind_rd_p3[l] & (entry[AKB_IE_TAG_LSB+:TAG_W] == tag);
      assign ind_entry_p3[l*ENTRY_W+:ENTRY_W] = entry;
      assign ind_target_p3[l*PC_W+:PC_W] = {
        pipe_pc_p3[l*PC_W+TGT_W+:PC_W-TGT_W], entry[AKB_IE_TGT_LSB+:TGT_W]
      };
    end
  endgenerate

endmodule
