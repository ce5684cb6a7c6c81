// =============================================================================
// akb_btb.v
// 2,048-entry 4-way main BTB, one lookup per half
// =============================================================================

module akb_btb (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [ 31:0] ctl_key0,
    input  wire [ 31:0] ctl_key1,
    input  wire         ctl_sweep,
    input  wire [  7:0] ctl_sweep_row,
    input  wire [  1:0] pipe_valid_p0,
    input  wire         pipe_hart_p0,
    input  wire [ 93:0] pipe_pc_p0,
    input  wire         pipe_blank_p0,
    // The lookup takes its PCs from its own flops. A's PC is read only by the
    // bound checker, and B's PC is compared with A's slot targets.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 93:0] pipe_pc_p1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 46:0] pipe_expect_p1,
    input  wire         trn_btb_valid,
    input  wire [  8:0] trn_btb_set,
    input  wire [  1:0] trn_btb_way,
    input  wire         trn_btb_alloc,
    input  wire [  3:0] trn_btb_valid_ways,
    input  wire [ 63:0] trn_btb_entry,
    /* verilator lint_off UNUSEDSIGNAL */
    // The near encode of slot 1 comes from training, so the block PC and
    // the middle target bits go unused
    input  wire [ 46:0] trn_btb_pc,
    input  wire         trn_btb_s1_new,
    input  wire [ 46:0] trn_btb_s1_target,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire         trn_btb_s1_near,
    input  wire [ 19:0] trn_btb_s1_disp,
    output wire [  1:0] btb_hit_p1,
    output wire [  3:0] btb_way_p1,
    output wire [  7:0] btb_valid_ways_p1,
    output wire [127:0] btb_entry_p1,
    output wire [  1:0] btb_end_p1,
    output wire [  1:0] btb_s0_valid_p1,
    output wire [  7:0] btb_s0_off_p1,
    output wire [  3:0] btb_s0_ctr_p1,
    output wire [  1:0] btb_s0_cmp_p1,
    output wire [ 93:0] btb_s0_target_p1,
    output wire [  5:0] btb_s1_type_p1,
    output wire [  7:0] btb_s1_off_p1,
    output wire [  3:0] btb_s1_ctr_p1,
    output wire [  1:0] btb_s1_cmp_p1,
    output wire [ 93:0] btb_s1_target_p1,
    output wire [  1:0] btb_s0_eq_p1,
    output wire [  1:0] btb_s1_eq_p1,
    output wire         btb_s0_eq_b_p1,
    output wire         btb_s1_eq_b_p1,
    output wire         btb_wr_ready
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
  localparam integer WAYS = AKB_BTB_WAYS;
  localparam integer WAY_W = AKB_BTB_WAY_W;
  localparam integer RAMS = HALVES * WAYS;
  localparam integer SET_W = AKB_BTB_SET_W;
  localparam integer ROW_W = SET_W - 1;
  localparam integer ROWS = AKB_BTB_SETS / HALVES;
  localparam integer ENTRY_W = AKB_BTB_ENTRY_W;
  localparam integer PC_W = AKB_PC_W;
  localparam integer NEAR_W = AKB_BTB_S1_TGT_W;
  localparam integer UPPER_W = PC_W - NEAR_W;
  localparam integer REGION_W = AKB_REGION_W;
  localparam integer REGION_LSB = PC_W - AKB_FAR_W;
  localparam integer FAR_TABLE_W = AKB_FAR_ENTRIES * AKB_FAR_W;
  localparam integer MID_W = NEAR_W - AKB_BTB_S0_TGT_W;
  localparam integer REFS = 2;
  localparam integer LFSR_W = 16;
  localparam [LFSR_W-1:0] LFSR_SEED = 16'hACE1;

  genvar w;
  genvar h;
  genvar l;
  genvar r;
  genvar e;

  // ===========================================================================
  // P0 read
  // ===========================================================================
  // The half of a block is pc[5], so A and B of a pair always read different
  // RAMs. Lane 0 wins a half that both lanes name, which a legal pair never does.
  wire [LANES-1:0] btb_rd_p0;
  wire [LANES-1:0] btb_half_p0;
  wire [LANES*SET_W-1:0] btb_set_p0;
  wire [HALVES-1:0] btb_rd_half_p0;
  wire [HALVES*ROW_W-1:0] btb_rd_row_p0;
  wire [HALVES*REGION_W-1:0] btb_half_region_p0;
  wire [HALVES*AKB_BTB_TAG_W-1:0] btb_half_tag_p0;
  wire [HALVES*UPPER_W-1:0] btb_half_inc_p0;
  wire [HALVES*UPPER_W-1:0] btb_half_dec_p0;

  // The tag and the upper target bits are formed per lane and picked by the
  // half, because behind the half select, which waits for the set hash, they
  // missed the clock.
  wire [LANES*AKB_BTB_TAG_W-1:0] btb_lane_tag_p0;
  wire [LANES*UPPER_W-1:0] btb_lane_inc_p0;
  wire [LANES*UPPER_W-1:0] btb_lane_dec_p0;

  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_set
      wire [ PC_W-1:0] pc = pipe_pc_p0[l*PC_W+:PC_W];
      wire [SET_W-1:0] set0 = akb_btb_set(pc, ctl_key0, 1'b0);
      wire [SET_W-1:0] set1 = akb_btb_set(pc, ctl_key1, 1'b1);
      wire [AKB_BTB_TAG_W-1:0] tag0 = akb_btb_tag(pc, ctl_key0, 1'b0);
      wire [AKB_BTB_TAG_W-1:0] tag1 = akb_btb_tag(pc, ctl_key1, 1'b1);

      assign btb_rd_p0[l] = pipe_valid_p0[l] & ~pipe_blank_p0 & ~ctl_sweep;
      assign btb_half_p0[l] = btb_set_p0[l*SET_W];
      assign btb_set_p0[l*SET_W+:SET_W] = pipe_hart_p0 ? set1 : set0;
      assign btb_lane_tag_p0[l*AKB_BTB_TAG_W+:AKB_BTB_TAG_W] = pipe_hart_p0 ? tag1 : tag0;
      assign btb_lane_inc_p0[l*UPPER_W+:UPPER_W] = pc[PC_W-1:NEAR_W] + 1'b1;
      assign btb_lane_dec_p0[l*UPPER_W+:UPPER_W] = pc[PC_W-1:NEAR_W] - 1'b1;
    end

    for (h = 0; h < HALVES; h = h + 1) begin : g_rd_half
      localparam [0:0] HALF = h;
      wire lane0 = btb_rd_p0[0] & (btb_half_p0[0] == HALF);
      wire lane1 = btb_rd_p0[1] & (btb_half_p0[1] == HALF);

      assign btb_rd_half_p0[h] = lane0 | lane1;
      assign btb_rd_row_p0[h*ROW_W+:ROW_W] = lane0 ? btb_set_p0[1+:ROW_W]
                                                   : btb_set_p0[SET_W+1+:ROW_W];

      assign btb_half_region_p0[h*REGION_W+:REGION_W] = lane0
          ? pipe_pc_p0[AKB_OFF_W+:REGION_W] : pipe_pc_p0[PC_W+AKB_OFF_W+:REGION_W];
      assign btb_half_tag_p0[h*AKB_BTB_TAG_W+:AKB_BTB_TAG_W] = lane0
          ? btb_lane_tag_p0[0+:AKB_BTB_TAG_W] : btb_lane_tag_p0[AKB_BTB_TAG_W+:AKB_BTB_TAG_W];
      assign btb_half_inc_p0[h*UPPER_W+:UPPER_W] = lane0
          ? btb_lane_inc_p0[0+:UPPER_W] : btb_lane_inc_p0[UPPER_W+:UPPER_W];
      assign btb_half_dec_p0[h*UPPER_W+:UPPER_W] = lane0
          ? btb_lane_dec_p0[0+:UPPER_W] : btb_lane_dec_p0[UPPER_W+:UPPER_W];
    end
  endgenerate

  // ===========================================================================
  // Training write
  // ===========================================================================
  wire btb_wr_half_tr = trn_btb_set[0];
  wire btb_wr_go_tr;
  wire [AKB_FAR_IDX_W-1:0] btb_far_idx_tr;
  wire [FAR_TABLE_W-1:0] btb_far_table;

  // A write waits only for a P0 read of its own half
  assign btb_wr_ready = ~btb_rd_half_p0[btb_wr_half_tr] & ~ctl_sweep;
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
      .btb_far_region_tr(trn_btb_s1_target[PC_W-1:REGION_LSB]),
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
  reg [ WAY_W-1:0] btb_free_way_tr;

  always @* begin
    casez (trn_btb_valid_ways)
      4'b???0: btb_free_way_tr = 2'd0;
      4'b??01: btb_free_way_tr = 2'd1;
      4'b?011: btb_free_way_tr = 2'd2;
      4'b0111: btb_free_way_tr = 2'd3;
      default: btb_free_way_tr = btb_lfsr_q[WAY_W-1:0];
    endcase
  end

  wire [WAY_W-1:0] btb_wr_way_tr = trn_btb_alloc ? btb_free_way_tr : trn_btb_way;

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
  // RAM 2*w+h holds way w of half h. The P0 read is the late select, so it
  // sits last in the address mux.
  wire [ROW_W-1:0] btb_wr_row_tr = ctl_sweep ? ctl_sweep_row : trn_btb_set[SET_W-1:1];
  wire [ENTRY_W-1:0] btb_ram_wdata = ctl_sweep ? {ENTRY_W{1'b0}} : btb_wdata_tr;
  wire [RAMS-1:0] btb_ram_en;
  wire [RAMS-1:0] btb_ram_we;
  wire [RAMS*ENTRY_W-1:0] btb_ram_rdata;

  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_way
      for (h = 0; h < HALVES; h = h + 1) begin : g_half
        localparam [WAY_W-1:0] WAY = w;
        localparam [0:0] HALF = h;

        wire wr_here = btb_wr_go_tr & (btb_wr_half_tr == HALF);
        wire [ROW_W-1:0] addr = btb_rd_half_p0[h] ? btb_rd_row_p0[h*ROW_W+:ROW_W] : btb_wr_row_tr;
        assign btb_ram_we[2*w+h] = ctl_sweep | wr_here;
        assign btb_ram_en[2*w+h] = ctl_sweep | btb_rd_half_p0[h] | (wr_here & (btb_wr_way_tr == WAY));

        akb_ram_sp #(
            .DEPTH (ROWS),
            .WIDTH (ENTRY_W),
            .ADDR_W(ROW_W)
        ) u_ram (
            .clk      (clk),
            .ram_en   (btb_ram_en[2*w+h]),
            .ram_we   (btb_ram_we[2*w+h]),
            .ram_addr (addr),
            .ram_wdata(btb_ram_wdata),
            .ram_rdata(btb_ram_rdata[(2*w+h)*ENTRY_W+:ENTRY_W])
        );
      end
    end
  endgenerate

  // ===========================================================================
  // P1 stage
  // ===========================================================================
  reg [LANES-1:0] btb_rd_p1;
  reg [LANES-1:0] btb_half_p1;
  // Read by the bound checker, the tag is formed in P0
  /* verilator lint_off UNUSEDSIGNAL */
  reg btb_hart_p1;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [HALVES*REGION_W-1:0] btb_half_region_p1;
  reg [HALVES*AKB_BTB_TAG_W-1:0] btb_half_tag_p1;
  reg [HALVES*UPPER_W-1:0] btb_half_inc_p1;
  reg [HALVES*UPPER_W-1:0] btb_half_dec_p1;

  // The region of each half is picked in P0 and held in flops of its own, so
  // that the lane select stays off the tag compare and the target adders.
  // The tag and the upper target bits are formed in P0 too, because the tag
  // hash and the 27-bit carry ahead of the slot decode missed the clock on the
  // way to the return stacks. A key changes only after a drain, whose blocks
  // read nothing, so the key of the P0 read is still in force in P1.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      btb_rd_p1          <= {LANES{1'b0}};
      btb_half_p1        <= {LANES{1'b0}};
      btb_hart_p1        <= 1'b0;
      btb_half_region_p1 <= {HALVES * REGION_W{1'b0}};
      btb_half_tag_p1    <= {HALVES * AKB_BTB_TAG_W{1'b0}};
      btb_half_inc_p1    <= {HALVES * UPPER_W{1'b0}};
      btb_half_dec_p1    <= {HALVES * UPPER_W{1'b0}};
    end else begin
      btb_rd_p1          <= btb_rd_p0;
      btb_half_p1        <= btb_half_p0;
      btb_hart_p1        <= pipe_hart_p0;
      btb_half_region_p1 <= btb_half_region_p0;
      btb_half_tag_p1    <= btb_half_tag_p0;
      btb_half_inc_p1    <= btb_half_inc_p0;
      btb_half_dec_p1    <= btb_half_dec_p0;
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup per half
  // ---------------------------------------------------------------------------
  // Each half is matched and decoded with the PC of the lane that read it.
  // The lane of a half comes from flops, so its PC mux stays ahead of the RAM
  // data, and the lane picks its half only after the way select.
  wire [HALVES-1:0] btb_rd_half_p1;
  wire [HALVES*WAYS-1:0] btb_half_valid_p1;
  wire [HALVES*WAYS-1:0] btb_half_match_p1;
  wire [HALVES*WAY_W-1:0] btb_half_way_p1;
  wire [HALVES*ENTRY_W-1:0] btb_half_entry_p1;
  wire [HALVES*PC_W-1:0] btb_half_s0_target_p1;
  wire [HALVES*PC_W-1:0] btb_half_s1_target_p1;
  wire [HALVES-1:0] btb_half_s0_eq_p1;
  wire [HALVES-1:0] btb_half_s1_eq_p1;
  wire [HALVES-1:0] btb_half_s0_eq_b_p1;
  wire [HALVES-1:0] btb_half_s1_eq_b_p1;
  wire [REFS*PC_W-1:0] btb_ref_p1 = {pipe_pc_p1[PC_W+:PC_W], pipe_expect_p1};
  wire [REFS*AKB_FAR_ENTRIES-1:0] btb_far_eq_p1;

  // Far regions against the next A and B's PC
  generate
    for (r = 0; r < REFS; r = r + 1) begin : g_far_eq
      for (e = 0; e < AKB_FAR_ENTRIES; e = e + 1) begin : g_entry
        assign btb_far_eq_p1[r*AKB_FAR_ENTRIES+e] =
            (btb_far_table[e*AKB_FAR_W+:AKB_FAR_W] == btb_ref_p1[r*PC_W+REGION_LSB+:AKB_FAR_W]);
      end
    end
  endgenerate

  generate
    for (h = 0; h < HALVES; h = h + 1) begin : g_lookup
      localparam [0:0] HALF = h;
      wire lane0 = btb_rd_p1[0] & (btb_half_p1[0] == HALF);
      wire lane1 = btb_rd_p1[1] & (btb_half_p1[1] == HALF);
      wire [REGION_W-1:0] region = btb_half_region_p1[h*REGION_W+:REGION_W];
      wire [AKB_BTB_TAG_W-1:0] tag = btb_half_tag_p1[h*AKB_BTB_TAG_W+:AKB_BTB_TAG_W];
      wire [UPPER_W-1:0] upper_inc = btb_half_inc_p1[h*UPPER_W+:UPPER_W];
      wire [UPPER_W-1:0] upper_dec = btb_half_dec_p1[h*UPPER_W+:UPPER_W];
      wire [WAYS-1:0] valid;
      wire [WAYS-1:0] match;
      wire [WAYS-1:0] sel;
      wire [WAYS*ENTRY_W-1:0] way_entry;
      wire [WAYS*PC_W-1:0] way_s0_target;
      wire [WAYS*PC_W-1:0] way_s1_target;
      reg [ENTRY_W-1:0] hit_entry;
      reg [PC_W-1:0] hit_s0_target;
      reg [PC_W-1:0] hit_s1_target;
      wire [WAYS-1:0] s0_eq;
      wire [WAYS-1:0] s1_eq;
      wire [WAYS-1:0] s0_eq_b;
      wire [WAYS-1:0] s1_eq_b;
      wire [REFS*3-1:0] upper_eq;
      wire [REFS*3-1:0] mid_eq;
      wire [MID_W-1:0] mid = region[NEAR_W-AKB_OFF_W-1-:MID_W];
      integer i;

      // Upper and middle target candidates of the half against both PCs
      for (r = 0; r < REFS; r = r + 1) begin : g_cand_eq
        wire [UPPER_W-1:0] ref_upper = btb_ref_p1[r*PC_W+NEAR_W+:UPPER_W];
        wire [MID_W-1:0] ref_mid = btb_ref_p1[r*PC_W+AKB_BTB_S0_TGT_W+:MID_W];
        wire [MID_W-1:0] mid_inc = mid + 1'b1;
        wire [MID_W-1:0] mid_dec = mid - 1'b1;

        assign upper_eq[r*3+0] = (region[REGION_W-1:NEAR_W-AKB_OFF_W] == ref_upper);
        assign upper_eq[r*3+1] = (upper_inc == ref_upper);
        assign upper_eq[r*3+2] = (upper_dec == ref_upper);
        assign mid_eq[r*3+0]   = (mid == ref_mid);
        assign mid_eq[r*3+1]   = (mid_inc == ref_mid);
        assign mid_eq[r*3+2]   = (mid_dec == ref_mid);
      end

      assign btb_rd_half_p1[h] = lane0 | lane1;

      for (w = 0; w < WAYS; w = w + 1) begin : g_match
        wire [ENTRY_W-1:0] entry = btb_ram_rdata[(2*w+h)*ENTRY_W+:ENTRY_W];

        assign way_entry[w*ENTRY_W+:ENTRY_W] = entry;
        assign valid[w] = btb_rd_half_p1[h]
                        & (entry[AKB_BE_S0V_BIT] | (entry[AKB_BE_S1TYP_LSB+:3] != AKB_BR_NONE));
        assign match[w] = valid[w] & (entry[AKB_BE_TAG_LSB+:AKB_BTB_TAG_W] == tag);

        akb_btb_decode u_decode (
            .btb_entry_p1    (entry),
            .btb_region_p1   (region),
            .btb_upper_inc_p1(upper_inc),
            .btb_upper_dec_p1(upper_dec),
            .btb_far_table   (btb_far_table),
            .btb_ref_low_p1  ({btb_ref_p1[PC_W+:NEAR_W], btb_ref_p1[0+:NEAR_W]}),
            .btb_upper_eq_p1 (upper_eq),
            .btb_mid_eq_p1   (mid_eq),
            .btb_far_eq_p1   (btb_far_eq_p1),
            .btb_s0_target_p1(way_s0_target[w*PC_W+:PC_W]),
            .btb_s1_target_p1(way_s1_target[w*PC_W+:PC_W]),
            .btb_s0_eq_p1    ({s0_eq_b[w], s0_eq[w]}),
            .btb_s1_eq_p1    ({s1_eq_b[w], s1_eq[w]})
        );
      end

      // Lowest matching way
      assign sel = match & ~(match << 1) & ~(match << 2) & ~(match << 3);

      always @* begin
        hit_entry     = {ENTRY_W{1'b0}};
        hit_s0_target = {PC_W{1'b0}};
        hit_s1_target = {PC_W{1'b0}};
        for (i = 0; i < WAYS; i = i + 1) begin
          hit_entry = hit_entry | (way_entry[i*ENTRY_W+:ENTRY_W] & {ENTRY_W{sel[i]}});
          hit_s0_target = hit_s0_target | (way_s0_target[i*PC_W+:PC_W] & {PC_W{sel[i]}});
          hit_s1_target = hit_s1_target | (way_s1_target[i*PC_W+:PC_W] & {PC_W{sel[i]}});
        end
      end

      assign btb_half_valid_p1[h*WAYS+:WAYS] = valid;
      assign btb_half_match_p1[h*WAYS+:WAYS] = match;
      assign btb_half_way_p1[h*WAY_W+:WAY_W] = {sel[3] | sel[2], sel[3] | sel[1]};
      assign btb_half_entry_p1[h*ENTRY_W+:ENTRY_W] = hit_entry;
      assign btb_half_s0_target_p1[h*PC_W+:PC_W] = hit_s0_target;
      assign btb_half_s1_target_p1[h*PC_W+:PC_W] = hit_s1_target;

      // The targets of every way are compared with the next A and with B's
      // PC beside the tag compare, and the hit picks the results. Behind the
      // way select the compares put the whole decode ahead of the P1 override.
      assign btb_half_s0_eq_p1[h]   = |(sel & s0_eq);
      assign btb_half_s1_eq_p1[h]   = |(sel & s1_eq);
      assign btb_half_s0_eq_b_p1[h] = |(sel & s0_eq_b);
      assign btb_half_s1_eq_b_p1[h] = |(sel & s1_eq_b);
    end
  endgenerate

  // ===========================================================================
  // Lane outputs
  // ===========================================================================
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LANES*WAYS-1:0] btb_way_match_p1;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      wire half = btb_half_p1[l];
      wire [WAYS-1:0] valid = {WAYS{btb_rd_p1[l]}} & btb_half_valid_p1[half*WAYS+:WAYS];
      wire [WAYS-1:0] match = {WAYS{btb_rd_p1[l]}} & btb_half_match_p1[half*WAYS+:WAYS];
      wire [WAY_W-1:0] way = {WAY_W{btb_rd_p1[l]}} & btb_half_way_p1[half*WAY_W+:WAY_W];
      wire [ENTRY_W-1:0] entry = {ENTRY_W{btb_rd_p1[l]}} & btb_half_entry_p1[half*ENTRY_W+:ENTRY_W];

      assign btb_way_match_p1[l*WAYS+:WAYS] = match;

      assign btb_hit_p1[l] = |match;
      assign btb_way_p1[l*WAY_W+:WAY_W] = way;
      assign btb_valid_ways_p1[l*WAYS+:WAYS] = valid;
      assign btb_entry_p1[l*ENTRY_W+:ENTRY_W] = entry;
      assign btb_end_p1[l] = entry[AKB_BE_END_BIT];
      assign btb_s0_valid_p1[l] = entry[AKB_BE_S0V_BIT];
      assign btb_s0_off_p1[l*AKB_OFF_W+:AKB_OFF_W] = entry[AKB_BE_S0OFF_LSB+:AKB_OFF_W];
      assign btb_s0_ctr_p1[l*AKB_CTR_W+:AKB_CTR_W] = entry[AKB_BE_S0CTR_LSB+:AKB_CTR_W];
      assign btb_s0_cmp_p1[l] = entry[AKB_BE_S0CMP_BIT];
      assign btb_s0_target_p1[l*PC_W+:PC_W] = {PC_W{btb_rd_p1[l]}}
                                            & btb_half_s0_target_p1[half*PC_W+:PC_W];
      assign btb_s1_type_p1[l*3+:3] = entry[AKB_BE_S1TYP_LSB+:3];
      assign btb_s1_off_p1[l*AKB_OFF_W+:AKB_OFF_W] = entry[AKB_BE_S1OFF_LSB+:AKB_OFF_W];
      assign btb_s1_ctr_p1[l*AKB_CTR_W+:AKB_CTR_W] = entry[AKB_BE_S1CTR_LSB+:AKB_CTR_W];
      assign btb_s1_cmp_p1[l] = entry[AKB_BE_S1CMP_BIT];
      assign btb_s1_target_p1[l*PC_W+:PC_W] = {PC_W{btb_rd_p1[l]}}
                                            & btb_half_s1_target_p1[half*PC_W+:PC_W];
      assign btb_s0_eq_p1[l] = btb_rd_p1[l] & btb_half_s0_eq_p1[half];
      assign btb_s1_eq_p1[l] = btb_rd_p1[l] & btb_half_s1_eq_p1[half];
    end
  endgenerate

  // B's PC is checked against A alone
  assign btb_s0_eq_b_p1 = btb_rd_p1[0] & btb_half_s0_eq_b_p1[btb_half_p1[0]];
  assign btb_s1_eq_b_p1 = btb_rd_p1[0] & btb_half_s1_eq_b_p1[btb_half_p1[0]];

endmodule
