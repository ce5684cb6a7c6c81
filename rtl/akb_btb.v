// =============================================================================
// akb_btb.v
// 2,048-entry 4-way main BTB
// =============================================================================

module akb_btb (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [31:0] ctl_key0,
    input  wire [31:0] ctl_key1,
    input  wire        ctl_sweep,
    input  wire [ 7:0] ctl_sweep_row,
    input  wire        pipe_valid_p0,
    input  wire        pipe_hart_p0,
    input  wire [46:0] pipe_pc_p0,
    input  wire        pipe_blank_p0,
    input  wire [46:0] pipe_pc_p1,
    input  wire        trn_btb_valid,
    input  wire [ 8:0] trn_btb_set,
    input  wire [ 1:0] trn_btb_way,
    input  wire        trn_btb_alloc,
    input  wire [ 3:0] trn_btb_valid_ways,
    input  wire [63:0] trn_btb_entry,
    /* verilator lint_off UNUSEDSIGNAL */
    // The near encode of slot 1 comes from training, so the block PC and
    // the middle target bits go unused
    input  wire [46:0] trn_btb_pc,
    input  wire        trn_btb_s1_new,
    input  wire [46:0] trn_btb_s1_target,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        trn_btb_s1_near,
    input  wire [19:0] trn_btb_s1_disp,
    output wire        btb_hit_p1,
    output wire [ 1:0] btb_way_p1,
    output wire [ 3:0] btb_valid_ways_p1,
    output wire [63:0] btb_entry_p1,
    output wire        btb_end_p1,
    output wire        btb_s0_valid_p1,
    output wire [ 3:0] btb_s0_off_p1,
    output wire [ 1:0] btb_s0_ctr_p1,
    output wire        btb_s0_cmp_p1,
    output wire [46:0] btb_s0_target_p1,
    output wire [ 2:0] btb_s1_type_p1,
    output wire [ 3:0] btb_s1_off_p1,
    output wire [ 1:0] btb_s1_ctr_p1,
    output wire        btb_s1_cmp_p1,
    output wire [46:0] btb_s1_target_p1,
    output wire        btb_wr_ready
);

  // The shared files hold names for every unit, and a hash uses only some bits
  // of its arguments
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "akb_defs.vh"
  `include "akb_hash.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RAMS = 2 * AKB_BTB_WAYS;
  localparam integer ROW_W = AKB_BTB_SET_W - 1;
  localparam integer ROWS = AKB_BTB_SETS / 2;
  localparam integer ENTRY_W = AKB_BTB_ENTRY_W;
  localparam integer NEAR_W = AKB_BTB_S1_TGT_W;
  localparam integer UPPER_W = AKB_PC_W - NEAR_W;
  localparam integer REGION_LSB = AKB_PC_W - AKB_FAR_W;
  localparam integer FAR_TABLE_W = AKB_FAR_ENTRIES * AKB_FAR_W;
  localparam integer LFSR_W = 16;
  localparam [LFSR_W-1:0] LFSR_SEED = 16'hACE1;

  genvar w;
  genvar h;

  // ===========================================================================
  // P0 read
  // ===========================================================================
  wire btb_rd_p0 = pipe_valid_p0 & ~pipe_blank_p0 & ~ctl_sweep;

  wire [AKB_BTB_SET_W-1:0] btb_set0_p0 = akb_btb_set(pipe_pc_p0, ctl_key0, 1'b0);
  wire [AKB_BTB_SET_W-1:0] btb_set1_p0 = akb_btb_set(pipe_pc_p0, ctl_key1, 1'b1);
  wire [AKB_BTB_SET_W-1:0] btb_set_p0 = pipe_hart_p0 ? btb_set1_p0 : btb_set0_p0;

  // ===========================================================================
  // Training write
  // ===========================================================================
  wire btb_wr_go_tr;
  wire [AKB_FAR_IDX_W-1:0] btb_far_idx_tr;
  wire [FAR_TABLE_W-1:0] btb_far_table;

  // A write waits only for a P0 read of its own half
  assign btb_wr_ready = ~(btb_rd_p0 & (btb_set_p0[ROW_W] == trn_btb_set[ROW_W])) & ~ctl_sweep;
  assign btb_wr_go_tr = trn_btb_valid & btb_wr_ready;

  // ---------------------------------------------------------------------------
  // Slot 1 target encode
  // ---------------------------------------------------------------------------
  // Training computes the near displacement when it builds the job, because
  // a 47-bit subtract here does not fit in the cycle of the write.
  wire btb_s1_near_tr = trn_btb_s1_near;
  wire [NEAR_W-1:0] btb_s1_disp_tr = trn_btb_s1_disp;

  wire btb_far_alloc_tr = btb_wr_go_tr & trn_btb_s1_new & ~btb_s1_near_tr;

  akb_btb_far u_far (
      .clk              (clk),
      .rst_n            (rst_n),
      .btb_far_region_tr(trn_btb_s1_target[AKB_PC_W-1:REGION_LSB]),
      .btb_far_alloc_tr (btb_far_alloc_tr),
      .btb_far_idx_tr   (btb_far_idx_tr),
      .btb_far_table    (btb_far_table)
  );

  wire [NEAR_W-1:0] btb_s1_code_tr = btb_s1_near_tr ? btb_s1_disp_tr
                                   : {btb_far_idx_tr, trn_btb_s1_target[REGION_LSB-1:0]};

  reg [ENTRY_W-1:0] btb_wdata_tr;

  always @* begin
    btb_wdata_tr = trn_btb_entry;
    if (trn_btb_s1_new) begin
      btb_wdata_tr[AKB_BE_S1TGT_LSB+:NEAR_W] = btb_s1_code_tr;
      btb_wdata_tr[AKB_BE_S1FAR_BIT]         = ~btb_s1_near_tr;
    end
  end

  // ---------------------------------------------------------------------------
  // Way allocation
  // ---------------------------------------------------------------------------
  reg [LFSR_W-1:0] btb_lfsr_q;
  reg [AKB_BTB_WAY_W-1:0] btb_free_way_tr;

  always @* begin
    casez (trn_btb_valid_ways)
      4'b???0: btb_free_way_tr = 2'd0;
      4'b??01: btb_free_way_tr = 2'd1;
      4'b?011: btb_free_way_tr = 2'd2;
      4'b0111: btb_free_way_tr = 2'd3;
      default: btb_free_way_tr = btb_lfsr_q[AKB_BTB_WAY_W-1:0];
    endcase
  end

  wire [AKB_BTB_WAY_W-1:0] btb_wr_way_tr = trn_btb_alloc ? btb_free_way_tr : trn_btb_way;

  // Fibonacci form shifting right, taps 16, 14, 13 and 11 at bits 0, 2, 3 and 5
  wire btb_lfsr_fb = btb_lfsr_q[0] ^ btb_lfsr_q[2] ^ btb_lfsr_q[3] ^ btb_lfsr_q[5];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      btb_lfsr_q <= LFSR_SEED;
    end else if (btb_wr_go_tr && trn_btb_alloc) begin
      btb_lfsr_q <= {btb_lfsr_fb, btb_lfsr_q[LFSR_W-1:1]};
    end
  end

  // ===========================================================================
  // RAM ports
  // ===========================================================================
  // The P0 read is the late select, so it sits last in the address mux.
  wire [ROW_W-1:0] btb_wr_row_tr = ctl_sweep ? ctl_sweep_row : trn_btb_set[ROW_W-1:0];
  wire [ENTRY_W-1:0] btb_ram_wdata = ctl_sweep ? {ENTRY_W{1'b0}} : btb_wdata_tr;
  wire [RAMS-1:0] btb_ram_en;
  wire [RAMS-1:0] btb_ram_we;
  wire [RAMS*ENTRY_W-1:0] btb_ram_rdata;

  generate
    for (w = 0; w < AKB_BTB_WAYS; w = w + 1) begin : g_way
      for (h = 0; h < 2; h = h + 1) begin : g_half
        localparam [AKB_BTB_WAY_W-1:0] WAY = w;
        localparam [0:0] HALF = h;

        wire btb_rd_half_p0 = btb_rd_p0 & (btb_set_p0[ROW_W] == HALF);
        wire btb_wr_half_tr = btb_wr_go_tr & (trn_btb_set[ROW_W] == HALF);
        wire [ROW_W-1:0] btb_ram_addr = btb_rd_half_p0 ? btb_set_p0[ROW_W-1:0] : btb_wr_row_tr;
        assign btb_ram_we[2*w+h] = ctl_sweep | btb_wr_half_tr;
        assign btb_ram_en[2*w+h] = ctl_sweep | btb_rd_half_p0
                                 | (btb_wr_half_tr & (btb_wr_way_tr == WAY));

        akb_ram_sp #(
            .DEPTH (ROWS),
            .WIDTH (ENTRY_W),
            .ADDR_W(ROW_W)
        ) u_ram (
            .clk      (clk),
            .ram_en   (btb_ram_en[2*w+h]),
            .ram_we   (btb_ram_we[2*w+h]),
            .ram_addr (btb_ram_addr),
            .ram_wdata(btb_ram_wdata),
            .ram_rdata(btb_ram_rdata[(2*w+h)*ENTRY_W+:ENTRY_W])
        );
      end
    end
  endgenerate

  // ===========================================================================
  // P1 stage
  // ===========================================================================
  reg btb_rd_p1;
  reg btb_hart_p1;
  reg btb_half_p1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      btb_rd_p1   <= 1'b0;
      btb_hart_p1 <= 1'b0;
      btb_half_p1 <= 1'b0;
    end else begin
      btb_rd_p1   <= btb_rd_p0;
      btb_hart_p1 <= pipe_hart_p0;
      btb_half_p1 <= btb_set_p0[ROW_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Tag match
  // ---------------------------------------------------------------------------
  wire [AKB_BTB_TAG_W-1:0] btb_tag0_p1 = akb_btb_tag(pipe_pc_p1, ctl_key0, 1'b0);
  wire [AKB_BTB_TAG_W-1:0] btb_tag1_p1 = akb_btb_tag(pipe_pc_p1, ctl_key1, 1'b1);
  wire [AKB_BTB_TAG_W-1:0] btb_tag_p1 = btb_hart_p1 ? btb_tag1_p1 : btb_tag0_p1;

  wire [UPPER_W-1:0] btb_upper_inc_p1 = pipe_pc_p1[AKB_PC_W-1:NEAR_W] + 1'b1;
  wire [UPPER_W-1:0] btb_upper_dec_p1 = pipe_pc_p1[AKB_PC_W-1:NEAR_W] - 1'b1;

  wire [AKB_BTB_WAYS*ENTRY_W-1:0] btb_way_entry_p1;
  wire [AKB_BTB_WAYS*AKB_PC_W-1:0] btb_way_s0_target_p1;
  wire [AKB_BTB_WAYS*AKB_PC_W-1:0] btb_way_s1_target_p1;
  wire [AKB_BTB_WAYS-1:0] btb_way_valid_p1;
  wire [AKB_BTB_WAYS-1:0] btb_way_match_p1;

  generate
    for (w = 0; w < AKB_BTB_WAYS; w = w + 1) begin : g_match
      wire [ENTRY_W-1:0] entry = btb_half_p1 ? btb_ram_rdata[(2*w+1)*ENTRY_W+:ENTRY_W]
                                             : btb_ram_rdata[(2*w)*ENTRY_W+:ENTRY_W];

      assign btb_way_entry_p1[w*ENTRY_W+:ENTRY_W] = entry;
      assign btb_way_valid_p1[w] = btb_rd_p1
                                 & (entry[AKB_BE_S0V_BIT]
                                   | (entry[AKB_BE_S1TYP_LSB+:3] != AKB_BR_NONE));
      assign btb_way_match_p1[w] = btb_way_valid_p1[w]
                                 & (entry[AKB_BE_TAG_LSB+:AKB_BTB_TAG_W] == btb_tag_p1);

      // Both RAMs of the pair are decoded and the half picks a target after
      // the adders. Picked ahead of them, the half select and its fan-out to
      // every entry bit came before the 20-bit adders and missed the clock.
      wire [2*AKB_PC_W-1:0] half_s0_target;
      wire [2*AKB_PC_W-1:0] half_s1_target;

      for (h = 0; h < 2; h = h + 1) begin : g_half_decode
        akb_btb_decode u_decode (
            .btb_entry_p1    (btb_ram_rdata[(2*w+h)*ENTRY_W+:ENTRY_W]),
            .btb_region_p1   (pipe_pc_p1[AKB_PC_W-1:AKB_OFF_W]),
            .btb_upper_inc_p1(btb_upper_inc_p1),
            .btb_upper_dec_p1(btb_upper_dec_p1),
            .btb_far_table   (btb_far_table),
            .btb_s0_target_p1(half_s0_target[h*AKB_PC_W+:AKB_PC_W]),
            .btb_s1_target_p1(half_s1_target[h*AKB_PC_W+:AKB_PC_W])
        );
      end

      assign btb_way_s0_target_p1[w*AKB_PC_W+:AKB_PC_W] = btb_half_p1 ?
          half_s0_target[AKB_PC_W+:AKB_PC_W] : half_s0_target[0+:AKB_PC_W];
      assign btb_way_s1_target_p1[w*AKB_PC_W+:AKB_PC_W] = btb_half_p1 ?
          half_s1_target[AKB_PC_W+:AKB_PC_W] : half_s1_target[0+:AKB_PC_W];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Way select
  // ---------------------------------------------------------------------------
  wire [AKB_BTB_WAYS-1:0] btb_sel_p1 = btb_way_match_p1 & ~(btb_way_match_p1 << 1)
                                     & ~(btb_way_match_p1 << 2) & ~(btb_way_match_p1 << 3);

  reg [ENTRY_W-1:0] btb_hit_entry_p1;
  reg [AKB_PC_W-1:0] btb_hit_s0_target_p1;
  reg [AKB_PC_W-1:0] btb_hit_s1_target_p1;
  integer i;

  always @* begin
    btb_hit_entry_p1     = {ENTRY_W{1'b0}};
    btb_hit_s0_target_p1 = {AKB_PC_W{1'b0}};
    btb_hit_s1_target_p1 = {AKB_PC_W{1'b0}};
    for (i = 0; i < AKB_BTB_WAYS; i = i + 1) begin
      btb_hit_entry_p1 = btb_hit_entry_p1
                       | (btb_way_entry_p1[i*ENTRY_W+:ENTRY_W] & {ENTRY_W{btb_sel_p1[i]}});
      btb_hit_s0_target_p1 = btb_hit_s0_target_p1
                           | (btb_way_s0_target_p1[i*AKB_PC_W+:AKB_PC_W] & {AKB_PC_W{btb_sel_p1[i]}});
      btb_hit_s1_target_p1 = btb_hit_s1_target_p1
                           | (btb_way_s1_target_p1[i*AKB_PC_W+:AKB_PC_W] & {AKB_PC_W{btb_sel_p1[i]}});
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign btb_hit_p1        = |btb_way_match_p1;
  assign btb_way_p1        = {btb_sel_p1[3] | btb_sel_p1[2], btb_sel_p1[3] | btb_sel_p1[1]};
  assign btb_valid_ways_p1 = btb_way_valid_p1;
  assign btb_entry_p1      = btb_hit_entry_p1;
  assign btb_end_p1        = btb_hit_entry_p1[AKB_BE_END_BIT];
  assign btb_s0_valid_p1   = btb_hit_entry_p1[AKB_BE_S0V_BIT];
  assign btb_s0_off_p1     = btb_hit_entry_p1[AKB_BE_S0OFF_LSB+:AKB_OFF_W];
  assign btb_s0_ctr_p1     = btb_hit_entry_p1[AKB_BE_S0CTR_LSB+:AKB_CTR_W];
  assign btb_s0_cmp_p1     = btb_hit_entry_p1[AKB_BE_S0CMP_BIT];
  assign btb_s0_target_p1  = btb_hit_s0_target_p1;
  assign btb_s1_type_p1    = btb_hit_entry_p1[AKB_BE_S1TYP_LSB+:3];
  assign btb_s1_off_p1     = btb_hit_entry_p1[AKB_BE_S1OFF_LSB+:AKB_OFF_W];
  assign btb_s1_ctr_p1     = btb_hit_entry_p1[AKB_BE_S1CTR_LSB+:AKB_CTR_W];
  assign btb_s1_cmp_p1     = btb_hit_entry_p1[AKB_BE_S1CMP_BIT];
  assign btb_s1_target_p1  = btb_hit_s1_target_p1;

endmodule
