// =============================================================================
// akb_bfn.v
// Bias-free neural direction predictor
// =============================================================================

module akb_bfn #(
    parameter integer RS_DEPTH = 36
) (
    input wire clk,
    input wire clk_tables,
    input wire rst_n,
    input wire [1:0] ctl_level,
    input wire [31:0] ctl_key0,
    input wire [31:0] ctl_key1,
    input wire ctl_sweep,
    input wire [7:0] ctl_sweep_row,
    input wire [1:0] pipe_valid_p0,
    input wire pipe_hart_p0,
    input wire [93:0] pipe_pc_p0,
    input wire pipe_blank_p0,
    input wire [1:0] pipe_valid_p1,
    input wire [93:0] pipe_pc_p1,
    input wire pipe_blank_p1,
    input wire [7:0] btb_s0_off_p1,
    input wire [7:0] btb_s1_off_p1,
    input wire [3:0] pipe_slot_valid_p1,
    input wire [11:0] pipe_slot_type_p1,
    input wire [3:0] pipe_reach_p1,
    input wire [3:0] pipe_taken_p1,
    input wire [RS_DEPTH*8-1:0] hist_w1d_row_p1,
    input wire [RS_DEPTH-1:0] hist_rs_valid_p1,
    input wire [RS_DEPTH-1:0] hist_rs_out_p1,
    input wire [10:0] hist_ghist_p1,
    input wire [3:0] pipe_btb_dir_p3,
    input wire [3:0] loop_use_p3,
    input wire [3:0] loop_pred_p3,
    input wire [7:0] sc_sign_p3,
    input wire [7:0] sc_conf_p3,
    input wire ctl_sc_en,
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
    input wire trn_bfn_theta_we,
    input wire [7:0] trn_bfn_theta,
    input wire [5:0] trn_bfn_tc,
    output wire [7:0] bfn_status_p1,
    output wire [3:0] bfn_dir_p3,
    output wire [7:0] bfn_src_p3,
    output wire [7:0] bfn_status_p3,
    output wire [51:0] bfn_sum_p3,
    output wire [3:0] bfn_scs_p3,
    output wire [3:0] bfn_scc_p3,
    output wire [3:0] bfn_scf_p3,
    output wire [7:0] bfn_theta,
    output wire [5:0] bfn_tc,
    output wire bfn_wread_p1,
    output wire bfn_rd0_grant,
    output wire [63:0] bfn_bst_rdata_tr,
    output wire bfn_rd1_grant,
    output wire [335:0] bfn_w2d_rdata_tr,
    output wire [RS_DEPTH*56-1:0] bfn_w1d_rdata_tr
);

  // Shared definitions, not all of which are used here
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "akb_defs.vh"
  `include "akb_hash.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HALVES = 2;
  localparam integer TYPE_W = 3;
  localparam integer SUMS = AKB_LANES * AKB_SLOTS;
  localparam integer OFFSETS = AKB_BST_ROW_BITS / 2;
  localparam integer BST_HALF_ROW_W = AKB_BST_ROW_W - 1;
  localparam integer W2D_WORD_W = AKB_W2D_ROW_W - 1;
  localparam integer W1D_WORD_BITS = 4 * AKB_W1D_ROW_BITS;
  localparam integer SLOT_W2D_BITS = AKB_W2D_TERMS * AKB_W_W;
  localparam integer TERMS = AKB_W2D_TERMS + RS_DEPTH;
  localparam integer ONES = TERMS - 1;
  localparam integer P2_VECTORS = 4;
  localparam integer P2_ONES = TERMS - P2_VECTORS;
  localparam integer P3_ONES = ONES - P2_ONES;
  localparam [AKB_THETA_W-1:0] THETA_RESET = AKB_THETA_INIT[AKB_THETA_W-1:0];

  function [AKB_SUM_W-1:0] extend_weight;
    input [AKB_W_W-1:0] weight;
    extend_weight = {{(AKB_SUM_W - AKB_W_W) {weight[AKB_W_W-1]}}, weight};
  endfunction

  // Only A's P1 slots are used, to shift B's unfiltered history
  wire [5:0] bfn_unused_lane1_p1 = {
    pipe_slot_valid_p1[3:2], pipe_reach_p1[3:2], pipe_taken_p1[3:2]
  };
  wire [TYPE_W*AKB_SLOTS-1:0] bfn_unused_type1_p1 = pipe_slot_type_p1[11:6];

  // No RAM has more than 128 words, so the top sweep row bit is not needed
  wire bfn_unused_sweep_row = ctl_sweep_row[AKB_SWEEP_ROW_W-1];

  // ===========================================================================
  // P0 status rows, one block per half
  // ===========================================================================

  wire bfn_neural_level = (ctl_level == AKB_LVL_NEURAL) || (ctl_level == AKB_LVL_LOOP);
  wire [AKB_KEY_W-1:0] bfn_key_p0 = pipe_hart_p0 ? ctl_key1 : ctl_key0;
  wire [AKB_LANES-1:0] bfn_read_p0 = pipe_valid_p0 & {AKB_LANES{~pipe_blank_p0 & bfn_neural_level}};
  wire [AKB_LANES-1:0] bfn_read_p1 = pipe_valid_p1 & {AKB_LANES{~pipe_blank_p1 & bfn_neural_level}};

  wire [AKB_LANES*AKB_BST_ROW_W-1:0] bfn_bst_row_p0;
  wire [AKB_LANES*AKB_W2D_ROW_W-1:0] bfn_w2d_row_p0;
  wire [AKB_LANES-1:0] bfn_half_p0;
  wire [AKB_LANES-1:0] bfn_half_p1;

  genvar lane;

  generate
    for (lane = 0; lane < AKB_LANES; lane = lane + 1) begin : g_lane_p0
      wire [AKB_PC_W-1:0] bfn_pc_p0 = pipe_pc_p0[lane*AKB_PC_W+:AKB_PC_W];

      assign bfn_bst_row_p0[lane*AKB_BST_ROW_W+:AKB_BST_ROW_W] = akb_bst_row(
          bfn_pc_p0, bfn_key_p0, pipe_hart_p0
      );
      assign bfn_w2d_row_p0[lane*AKB_W2D_ROW_W+:AKB_W2D_ROW_W] = akb_w2d_row(
          bfn_pc_p0, bfn_key_p0, pipe_hart_p0
      );
      assign bfn_half_p0[lane] = bfn_pc_p0[AKB_OFF_W];
      assign bfn_half_p1[lane] = pipe_pc_p1[lane*AKB_PC_W+AKB_OFF_W];
    end
  endgenerate

  // Offsets from the block start on
  reg [AKB_LANES*OFFSETS-1:0] bfn_from_p0;
  integer from_lane;
  integer offset;

  always @* begin
    for (from_lane = 0; from_lane < AKB_LANES; from_lane = from_lane + 1) begin
      for (offset = 0; offset < OFFSETS; offset = offset + 1) begin
        bfn_from_p0[from_lane*OFFSETS+offset] =
            (offset[AKB_OFF_W-1:0] >= pipe_pc_p0[from_lane*AKB_PC_W+:AKB_OFF_W]);
      end
    end
  end

  // Half h is read by the block whose PC lies in it. The two blocks of a pair
  // always lie in different halves.
  wire [HALVES-1:0] bfn_half_read_p0;
  wire [HALVES-1:0] bfn_half_lane_p0;
  wire [HALVES*BST_HALF_ROW_W-1:0] bfn_half_row_p0;
  wire [HALVES*OFFSETS-1:0] bfn_half_from_p0;
  wire [HALVES*W2D_WORD_W-1:0] bfn_half_w2d_p0;

  genvar half;

  generate
    for (half = 0; half < HALVES; half = half + 1) begin : g_half_p0
      localparam [0:0] HALF_BIT = half;
      wire [AKB_LANES-1:0] bfn_in_half = {bfn_half_p0[1] == HALF_BIT, bfn_half_p0[0] == HALF_BIT};
      wire bfn_lane = bfn_half_lane_p0[half];

      assign bfn_half_read_p0[half] = |(bfn_read_p0 & bfn_in_half);
      assign bfn_half_lane_p0[half] = bfn_read_p0[1] & bfn_in_half[1];
      assign bfn_half_row_p0[half*BST_HALF_ROW_W+:BST_HALF_ROW_W] =
          bfn_bst_row_p0[bfn_lane*AKB_BST_ROW_W+1+:BST_HALF_ROW_W];
      assign bfn_half_from_p0[half*OFFSETS+:OFFSETS] = bfn_from_p0[bfn_lane*OFFSETS+:OFFSETS];
      assign bfn_half_w2d_p0[half*W2D_WORD_W+:W2D_WORD_W] =
          bfn_w2d_row_p0[bfn_lane*AKB_W2D_ROW_W+1+:W2D_WORD_W];
    end
  endgenerate

  // The 2D rows and the offset masks go to P1 as registers, to keep the hash
  // and the compare out of the weight read path.
  reg [HALVES*OFFSETS-1:0] bfn_half_from_p1;
  reg [HALVES*W2D_WORD_W-1:0] bfn_half_w2d_p1;

  always @(posedge clk) begin
    bfn_half_from_p1 <= bfn_half_from_p0;
    bfn_half_w2d_p1  <= bfn_half_w2d_p0;
  end

  // ===========================================================================
  // P1 weight word of each 1D bank
  // ===========================================================================

  wire [RS_DEPTH*AKB_W1D_WORD_W-1:0] bfn_w1d_word_p1;

  genvar bank;

  generate
    for (bank = 0; bank < RS_DEPTH; bank = bank + 1) begin : g_word_p1
      assign bfn_w1d_word_p1[bank*AKB_W1D_WORD_W+:AKB_W1D_WORD_W] = akb_w1d_word(
          hist_w1d_row_p1[bank*AKB_W1D_ROW_W+:AKB_W1D_ROW_W]
      );
    end
  endgenerate

  // ===========================================================================
  // Tables
  // ===========================================================================

  wire [AKB_LANES-1:0] bfn_neural_p1;
  wire [AKB_LANES*AKB_BST_ROW_BITS-1:0] bfn_bst_rdata_p1;
  wire [HALVES*AKB_W2D_ROW_BITS-1:0] bfn_w2d_half_rdata;
  wire [RS_DEPTH*W1D_WORD_BITS-1:0] bfn_w1d_rdata;

  akb_bfn_tables #(
      .RS_DEPTH(RS_DEPTH)
  ) u_tables (
      .clk_tables        (clk_tables),
      .rst_n             (rst_n),
      .ctl_sweep         (ctl_sweep),
      .ctl_sweep_row     (ctl_sweep_row[AKB_SWEEP_ROW_W-2:0]),
      .bfn_half_read_p0  (bfn_half_read_p0),
      .bfn_half_row_p0   (bfn_half_row_p0),
      .bfn_read_p1       (bfn_read_p1),
      .bfn_half_p1       (bfn_half_p1),
      .bfn_half_from_p1  (bfn_half_from_p1),
      .bfn_half_w2d_p1   (bfn_half_w2d_p1),
      .bfn_w1d_word_p1   (bfn_w1d_word_p1),
      .trn_bfn_rd0_valid (trn_bfn_rd0_valid),
      .trn_bfn_bst_rvalid(trn_bfn_bst_rvalid),
      .trn_bfn_bst_row   (trn_bfn_bst_row),
      .trn_bfn_rd1_valid (trn_bfn_rd1_valid),
      .trn_bfn_w2d_rvalid(trn_bfn_w2d_rvalid),
      .trn_bfn_w2d_row   (trn_bfn_w2d_row),
      .trn_bfn_w1d_word  (trn_bfn_w1d_word),
      .trn_bfn_bst_we    (trn_bfn_bst_we),
      .trn_bfn_bst_wrow  (trn_bfn_bst_wrow),
      .trn_bfn_bst_wdata (trn_bfn_bst_wdata),
      .trn_bfn_bst_wmask (trn_bfn_bst_wmask),
      .trn_bfn_w2d_we    (trn_bfn_w2d_we),
      .trn_bfn_w2d_wrow  (trn_bfn_w2d_wrow),
      .trn_bfn_w2d_wdata (trn_bfn_w2d_wdata),
      .trn_bfn_w1d_we    (trn_bfn_w1d_we),
      .trn_bfn_w1d_wword (trn_bfn_w1d_wword),
      .trn_bfn_w1d_wdata (trn_bfn_w1d_wdata),
      .trn_bfn_w1d_wmask (trn_bfn_w1d_wmask),
      .bfn_wread_p1      (bfn_wread_p1),
      .bfn_neural_p1     (bfn_neural_p1),
      .bfn_bst_rdata_p1  (bfn_bst_rdata_p1),
      .bfn_rd0_grant     (bfn_rd0_grant),
      .bfn_rd1_grant     (bfn_rd1_grant),
      .bfn_bst_rdata_tr  (bfn_bst_rdata_tr),
      .bfn_w2d_rdata_tr  (bfn_w2d_rdata_tr),
      .bfn_w2d_half_rdata(bfn_w2d_half_rdata),
      .bfn_w1d_rdata     (bfn_w1d_rdata)
  );

  assign bfn_w1d_rdata_tr = bfn_w1d_rdata;

  // ===========================================================================
  // P1 statuses and stage register
  // ===========================================================================

  wire [AKB_LANES*AKB_W1D_LANE_W-1:0] bfn_w1d_lane_p1;
  wire [AKB_SLOTS-1:0] bfn_a_shift_p1;

  generate
    for (lane = 0; lane < AKB_LANES; lane = lane + 1) begin : g_lane_p1
      wire [AKB_BST_ROW_BITS-1:0] bfn_row =
          bfn_bst_rdata_p1[lane*AKB_BST_ROW_BITS+:AKB_BST_ROW_BITS];
      wire [AKB_OFF_W-1:0] bfn_off0 = btb_s0_off_p1[lane*AKB_OFF_W+:AKB_OFF_W];
      wire [AKB_OFF_W-1:0] bfn_off1 = btb_s1_off_p1[lane*AKB_OFF_W+:AKB_OFF_W];

      assign bfn_status_p1[lane*2*AKB_SLOTS+:2] = bfn_read_p1[lane] ? bfn_row[2*bfn_off0+:2] :
                                                                      AKB_ST_UNSEEN;
      assign bfn_status_p1[lane*2*AKB_SLOTS+2+:2] = bfn_read_p1[lane] ? bfn_row[2*bfn_off1+:2] :
                                                                        AKB_ST_UNSEEN;
      assign bfn_w1d_lane_p1[lane*AKB_W1D_LANE_W+:AKB_W1D_LANE_W] = akb_w1d_lane(
          pipe_pc_p1[lane*AKB_PC_W+:AKB_PC_W]
      );
    end
  endgenerate

  // A's reached conditional slots, which shift B's unfiltered history
  assign bfn_a_shift_p1[0] = pipe_slot_valid_p1[0] & pipe_reach_p1[0] &
                             (pipe_slot_type_p1[TYPE_W-1:0] == AKB_BR_COND);
  assign bfn_a_shift_p1[1] = pipe_slot_valid_p1[1] & pipe_reach_p1[1] &
                             (pipe_slot_type_p1[2*TYPE_W-1:TYPE_W] == AKB_BR_COND);

  reg [               AKB_LANES-1:0] bfn_neural_p2;
  reg [                  2*SUMS-1:0] bfn_status_p2;
  reg [               AKB_LANES-1:0] bfn_half_p2;
  reg [AKB_LANES*AKB_W1D_LANE_W-1:0] bfn_w1d_lane_p2;
  reg [            AKB_UNFILT_W-1:0] bfn_ghist_p2;
  reg [               AKB_SLOTS-1:0] bfn_a_shift_p2;
  reg [               AKB_SLOTS-1:0] bfn_a_taken_p2;
  reg [                RS_DEPTH-1:0] bfn_rs_valid_p2;
  reg [                RS_DEPTH-1:0] bfn_rs_out_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bfn_neural_p2 <= {AKB_LANES{1'b0}};
      bfn_status_p2 <= {SUMS{AKB_ST_UNSEEN}};
    end else begin
      bfn_neural_p2 <= bfn_neural_p1;
      bfn_status_p2 <= bfn_status_p1;
    end
  end

  // The weight rows reach P2 straight from the RAMs. Only the history and the
  // row selects are held.
  always @(posedge clk) begin
    if (bfn_read_p1[0]) begin
      bfn_half_p2     <= bfn_half_p1;
      bfn_w1d_lane_p2 <= bfn_w1d_lane_p1;
      bfn_ghist_p2    <= hist_ghist_p1;
      bfn_a_shift_p2  <= bfn_a_shift_p1;
      bfn_a_taken_p2  <= pipe_taken_p1[AKB_SLOTS-1:0];
      bfn_rs_valid_p2 <= hist_rs_valid_p1;
      bfn_rs_out_p2   <= hist_rs_out_p1;
    end
  end

  // ===========================================================================
  // P2 unfiltered history of each block
  // ===========================================================================

  reg [AKB_UNFILT_W-1:0] bfn_ghist_b_p2;

  always @* begin
    case (bfn_a_shift_p2)
      2'b01: bfn_ghist_b_p2 = {bfn_ghist_p2[AKB_UNFILT_W-2:0], bfn_a_taken_p2[0]};
      2'b10: bfn_ghist_b_p2 = {bfn_ghist_p2[AKB_UNFILT_W-2:0], bfn_a_taken_p2[1]};
      2'b11:
      bfn_ghist_b_p2 = {bfn_ghist_p2[AKB_UNFILT_W-3:0], bfn_a_taken_p2[0], bfn_a_taken_p2[1]};
      default: bfn_ghist_b_p2 = bfn_ghist_p2;
    endcase
  end

  wire [AKB_LANES*AKB_UNFILT_W-1:0] bfn_lane_ghist_p2 = {bfn_ghist_b_p2, bfn_ghist_p2};

  // ===========================================================================
  // P2 terms and first carry-save levels
  // ===========================================================================
  // A term with a -1 factor enters as the inverted weight. The +1 that completes
  // its negation is one bit of the block's ones vector, ordered as the 11 global
  // outcomes and then the stack depths. Both slots of a block share the bits.

  reg  [     AKB_LANES*P3_ONES-1:0] bfn_ones_p3;
  reg  [                2*SUMS-1:0] bfn_status_p3_q;
  wire [                  SUMS-1:0] bfn_negative_p3;
  wire [                  SUMS-1:0] bfn_low_p3;
  reg  [           AKB_THETA_W-1:0] bfn_theta_q;
  reg  [              AKB_TC_W-1:0] bfn_tc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bfn_status_p3_q <= {SUMS{AKB_ST_UNSEEN}};
    end else begin
      bfn_status_p3_q <= bfn_status_p2;
    end
  end

  assign bfn_status_p3 = bfn_status_p3_q;

  genvar slot;
  genvar term;

  wire [AKB_SUM_W-1:0] bfn_theta_wide = {{(AKB_SUM_W - AKB_THETA_W) {1'b0}}, bfn_theta_q};

  generate
    for (lane = 0; lane < AKB_LANES; lane = lane + 1) begin : g_lane
      wire [AKB_UNFILT_W-1:0] bfn_ghist = bfn_lane_ghist_p2[lane*AKB_UNFILT_W+:AKB_UNFILT_W];
      wire [ONES-1:0] bfn_ones_p2 = {bfn_rs_valid_p2 & ~bfn_rs_out_p2, ~bfn_ghist};
      wire [AKB_W2D_ROW_BITS-1:0] bfn_w2d_p2 =
          bfn_w2d_half_rdata[bfn_half_p2[lane]*AKB_W2D_ROW_BITS+:AKB_W2D_ROW_BITS];
      wire [AKB_W1D_LANE_W-1:0] bfn_w1d_lane = bfn_w1d_lane_p2[lane*AKB_W1D_LANE_W+:AKB_W1D_LANE_W];
      wire [RS_DEPTH*AKB_W1D_ROW_BITS-1:0] bfn_w1d_p2;

      // Own row of each 1D word
      for (bank = 0; bank < RS_DEPTH; bank = bank + 1) begin : g_w1d_row
        wire [W1D_WORD_BITS-1:0] bfn_word = bfn_w1d_rdata[bank*W1D_WORD_BITS+:W1D_WORD_BITS];
        assign bfn_w1d_p2[bank*AKB_W1D_ROW_BITS+:AKB_W1D_ROW_BITS] =
            bfn_word[bfn_w1d_lane*AKB_W1D_ROW_BITS+:AKB_W1D_ROW_BITS];
      end

      // A block without a weight read leaves P3 with a sum of zero
      always @(posedge clk) begin
        bfn_ones_p3[lane*P3_ONES+:P3_ONES] <= bfn_neural_p2[lane] ? bfn_ones_p2[ONES-1:P2_ONES] :
                                                                    {P3_ONES{1'b0}};
      end

      for (slot = 0; slot < AKB_SLOTS; slot = slot + 1) begin : g_slot
        localparam integer SUM_ID = lane * AKB_SLOTS + slot;

        wire [TERMS*AKB_SUM_W-1:0] bfn_terms_p2;
        wire [P2_VECTORS*AKB_SUM_W-1:0] bfn_vectors_p2;
        reg [P2_VECTORS*AKB_SUM_W-1:0] bfn_vectors_p3;
        wire [2*AKB_SUM_W-1:0] bfn_pair_p3;
        wire [AKB_SUM_W-1:0] bfn_sum;
        wire [P3_ONES-1:0] bfn_lane_ones_p3 = bfn_ones_p3[lane*P3_ONES+:P3_ONES];

        // Bias
        assign bfn_terms_p2[AKB_SUM_W-1:0] = extend_weight(bfn_w2d_p2[slot*SLOT_W2D_BITS+:AKB_W_W]);

        // Unfiltered outcomes
        for (term = 1; term < AKB_W2D_TERMS; term = term + 1) begin : g_w2d
          wire [AKB_W_W-1:0] bfn_weight = bfn_w2d_p2[slot*SLOT_W2D_BITS+term*AKB_W_W+:AKB_W_W];

          assign bfn_terms_p2[term*AKB_SUM_W+:AKB_SUM_W] = extend_weight(
              bfn_ghist[term-1] ? bfn_weight : ~bfn_weight
          );
        end

        // Recency stack depths
        for (term = 0; term < RS_DEPTH; term = term + 1) begin : g_w1d
          wire [AKB_W_W-1:0] bfn_weight = bfn_w1d_p2[term*AKB_W1D_ROW_BITS+slot*AKB_W_W+:AKB_W_W];

          assign bfn_terms_p2[(AKB_W2D_TERMS+term)*AKB_SUM_W+:AKB_SUM_W] =
              !bfn_rs_valid_p2[term] ? {AKB_SUM_W{1'b0}} :
              extend_weight(
              bfn_rs_out_p2[term] ? bfn_weight : ~bfn_weight
          );
        end

        akb_bfn_csa #(
            .IN_COUNT (TERMS),
            .OUT_COUNT(P2_VECTORS),
            .WIDTH    (AKB_SUM_W)
        ) u_csa_p2 (
            .bfn_terms  (bfn_terms_p2),
            .bfn_ones   (bfn_ones_p2[P2_ONES-1:0]),
            .bfn_vectors(bfn_vectors_p2)
        );

        always @(posedge clk) begin
          bfn_vectors_p3 <= bfn_neural_p2[lane] ? bfn_vectors_p2 :
                                                  {(P2_VECTORS * AKB_SUM_W) {1'b0}};
        end

        // =====================================================================
        // P3 last carry-save levels and final add
        // =====================================================================

        akb_bfn_csa #(
            .IN_COUNT (P2_VECTORS),
            .OUT_COUNT(2),
            .WIDTH    (AKB_SUM_W)
        ) u_csa_p3 (
            .bfn_terms  (bfn_vectors_p3),
            .bfn_ones   (bfn_lane_ones_p3[P3_ONES-2:0]),
            .bfn_vectors(bfn_pair_p3)
        );

        assign bfn_sum = bfn_pair_p3[AKB_SUM_W-1:0] + bfn_pair_p3[2*AKB_SUM_W-1:AKB_SUM_W] +
                         {{(AKB_SUM_W - 1) {1'b0}}, bfn_lane_ones_p3[P3_ONES-1]};

        assign bfn_sum_p3[SUM_ID*AKB_SUM_W+:AKB_SUM_W] = bfn_sum;
        assign bfn_negative_p3[SUM_ID] = bfn_sum[AKB_SUM_W-1];

        // Low confidence, |sum| at most the threshold. Each bound adds the
        // threshold to the carry-save pair with one more full-adder level, so
        // the test runs beside the final add rather than after it. The sum
        // never comes within the threshold of the 13-bit range, so the sign
        // bits are exact.
        wire [AKB_SUM_W-1:0] bfn_bound_hi = ~bfn_theta_wide;
        wire [AKB_SUM_W-1:0] bfn_bound_lo = bfn_theta_wide;
        wire [AKB_SUM_W-1:0] bfn_hi_save = bfn_pair_p3[AKB_SUM_W-1:0] ^
                                           bfn_pair_p3[2*AKB_SUM_W-1:AKB_SUM_W] ^ bfn_bound_hi;
        wire [AKB_SUM_W-1:0] bfn_hi_carry =
            (bfn_pair_p3[AKB_SUM_W-1:0] & bfn_pair_p3[2*AKB_SUM_W-1:AKB_SUM_W]) |
            (bfn_pair_p3[AKB_SUM_W-1:0] & bfn_bound_hi) |
            (bfn_pair_p3[2*AKB_SUM_W-1:AKB_SUM_W] & bfn_bound_hi);
        wire [AKB_SUM_W-1:0] bfn_lo_save = bfn_pair_p3[AKB_SUM_W-1:0] ^
                                           bfn_pair_p3[2*AKB_SUM_W-1:AKB_SUM_W] ^ bfn_bound_lo;
        wire [AKB_SUM_W-1:0] bfn_lo_carry =
            (bfn_pair_p3[AKB_SUM_W-1:0] & bfn_pair_p3[2*AKB_SUM_W-1:AKB_SUM_W]) |
            (bfn_pair_p3[AKB_SUM_W-1:0] & bfn_bound_lo) |
            (bfn_pair_p3[2*AKB_SUM_W-1:AKB_SUM_W] & bfn_bound_lo);

        // sum - threshold - 1 and sum + threshold
        wire [AKB_SUM_W-1:0] bfn_above = bfn_hi_save + {bfn_hi_carry[AKB_SUM_W-2:0], 1'b0} +
                                         {{(AKB_SUM_W - 1) {1'b0}}, bfn_lane_ones_p3[P3_ONES-1]};
        wire [AKB_SUM_W-1:0] bfn_below = bfn_lo_save + {bfn_lo_carry[AKB_SUM_W-2:0], 1'b0} +
                                         {{(AKB_SUM_W - 1) {1'b0}}, bfn_lane_ones_p3[P3_ONES-1]};

        assign bfn_low_p3[SUM_ID] = bfn_above[AKB_SUM_W-1] & ~bfn_below[AKB_SUM_W-1];

        // The top carries leave the 13-bit range
        wire [1:0] bfn_unused_carry = {bfn_hi_carry[AKB_SUM_W-1], bfn_lo_carry[AKB_SUM_W-1]};
      end
    end
  endgenerate

  // ===========================================================================
  // P3 direction selection
  // ===========================================================================

  akb_bfn_select u_select (
      .ctl_level      (ctl_level),
      .ctl_sc_en      (ctl_sc_en),
      .bfn_status_p3  (bfn_status_p3_q),
      .bfn_negative_p3(bfn_negative_p3),
      .bfn_low_p3     (bfn_low_p3),
      .pipe_btb_dir_p3(pipe_btb_dir_p3),
      .loop_use_p3    (loop_use_p3),
      .loop_pred_p3   (loop_pred_p3),
      .sc_sign_p3     (sc_sign_p3),
      .sc_conf_p3     (sc_conf_p3),
      .bfn_dir_p3     (bfn_dir_p3),
      .bfn_src_p3     (bfn_src_p3),
      .bfn_scs_p3     (bfn_scs_p3),
      .bfn_scc_p3     (bfn_scc_p3),
      .bfn_scf_p3     (bfn_scf_p3)
  );

  // ===========================================================================
  // Threshold and training count
  // ===========================================================================
  // Both are held at their reset values for the whole sweep, which leaves the
  // same state as a clear at its start because no job runs during a sweep.

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bfn_theta_q <= THETA_RESET;
      bfn_tc_q    <= {AKB_TC_W{1'b0}};
    end else if (ctl_sweep) begin
      bfn_theta_q <= THETA_RESET;
      bfn_tc_q    <= {AKB_TC_W{1'b0}};
    end else if (trn_bfn_theta_we) begin
      bfn_theta_q <= trn_bfn_theta;
      bfn_tc_q    <= trn_bfn_tc;
    end
  end

  assign bfn_theta = bfn_theta_q;
  assign bfn_tc    = bfn_tc_q;

endmodule
