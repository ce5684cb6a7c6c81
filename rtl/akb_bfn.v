// =============================================================================
// akb_bfn.v
// Bias-free neural direction predictor
// =============================================================================

module akb_bfn #(
    parameter integer RS_DEPTH = 36
) (
    input  wire                   clk,
    input  wire                   clk_tables,
    input  wire                   rst_n,
    input  wire [            1:0] ctl_level,
    input  wire [           31:0] ctl_key0,
    input  wire [           31:0] ctl_key1,
    input  wire                   ctl_sweep,
    input  wire [            7:0] ctl_sweep_row,
    input  wire                   pipe_valid_p0,
    input  wire                   pipe_hart_p0,
    input  wire [           46:0] pipe_pc_p0,
    input  wire                   pipe_blank_p0,
    input  wire                   pipe_valid_p1,
    input  wire                   pipe_blank_p1,
    input  wire [            3:0] btb_s0_off_p1,
    input  wire [            3:0] btb_s1_off_p1,
    input  wire [ RS_DEPTH*8-1:0] hist_w1d_row_p1,
    input  wire [   RS_DEPTH-1:0] hist_rs_valid_p1,
    input  wire [   RS_DEPTH-1:0] hist_rs_out_p1,
    input  wire [           10:0] hist_ghist_p1,
    input  wire [            1:0] pipe_btb_dir_p3,
    input  wire [            1:0] loop_use_p3,
    input  wire [            1:0] loop_pred_p3,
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
    input  wire                   trn_bfn_theta_we,
    input  wire [            7:0] trn_bfn_theta,
    input  wire [            5:0] trn_bfn_tc,
    output wire [            3:0] bfn_status_p1,
    output wire [            1:0] bfn_dir_p3,
    output wire [            3:0] bfn_src_p3,
    output wire [            3:0] bfn_status_p3,
    output wire [           25:0] bfn_sum_p3,
    output wire [            7:0] bfn_theta,
    output wire [            5:0] bfn_tc,
    output wire                   bfn_rd0_grant,
    output wire [           31:0] bfn_bst_rdata_tr,
    output wire                   bfn_rd1_grant,
    output wire [          167:0] bfn_w2d_rdata_tr,
    output wire [RS_DEPTH*14-1:0] bfn_w1d_rdata_tr
);

  // Shared definitions, not all of which are used here
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "akb_defs.vh"
  `include "akb_hash.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer OFFSETS = AKB_BST_ROW_BITS / 2;
  localparam integer W1D_BITS = RS_DEPTH * AKB_W1D_ROW_BITS;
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

  // ===========================================================================
  // P0 status read and P1 weight rows
  // ===========================================================================

  wire bfn_neural_level = (ctl_level == AKB_LVL_NEURAL) || (ctl_level == AKB_LVL_LOOP);
  wire [AKB_KEY_W-1:0] bfn_key_p0 = pipe_hart_p0 ? ctl_key1 : ctl_key0;
  wire bfn_read_p0 = pipe_valid_p0 & ~pipe_blank_p0 & bfn_neural_level;
  wire bfn_read_p1 = pipe_valid_p1 & ~pipe_blank_p1 & bfn_neural_level;
  wire [AKB_BST_ROW_W-1:0] bfn_bst_row_p0 = akb_bst_row(pipe_pc_p0, bfn_key_p0, pipe_hart_p0);
  wire [AKB_W2D_ROW_W-1:0] bfn_w2d_row_p0 = akb_w2d_row(pipe_pc_p0, bfn_key_p0, pipe_hart_p0);

  // Offsets from the block start on
  reg  [      OFFSETS-1:0] bfn_from_p0;
  integer offset;

  always @* begin
    for (offset = 0; offset < OFFSETS; offset = offset + 1) begin
      bfn_from_p0[offset] = (offset[AKB_OFF_W-1:0] >= pipe_pc_p0[AKB_OFF_W-1:0]);
    end
  end

  // The 2D row and the offset mask go to P1 as registers, to keep the hash
  // and the compare out of the weight read path.
  reg  [      OFFSETS-1:0] bfn_from_p1;
  reg  [AKB_W2D_ROW_W-1:0] bfn_w2d_row_p1;

  always @(posedge clk) begin
    bfn_from_p1    <= bfn_from_p0;
    bfn_w2d_row_p1 <= bfn_w2d_row_p0;
  end

  wire [AKB_BST_ROW_BITS-1:0] bfn_bst_rdata;
  wire [AKB_W2D_ROW_BITS-1:0] bfn_w2d_rdata;
  wire [W1D_BITS-1:0] bfn_w1d_rdata;
  wire bfn_wread_p1;

  akb_bfn_tables #(
      .RS_DEPTH(RS_DEPTH)
  ) u_tables (
      .clk_tables       (clk_tables),
      .rst_n            (rst_n),
      .ctl_sweep        (ctl_sweep),
      .ctl_sweep_row    (ctl_sweep_row),
      .bfn_read_p0      (bfn_read_p0),
      .bfn_bst_row_p0   (bfn_bst_row_p0),
      .bfn_read_p1      (bfn_read_p1),
      .bfn_from_p1      (bfn_from_p1),
      .bfn_w2d_row_p1   (bfn_w2d_row_p1),
      .bfn_w1d_row_p1   (hist_w1d_row_p1),
      .trn_bfn_rd0_valid(trn_bfn_rd0_valid),
      .trn_bfn_bst_row  (trn_bfn_bst_row),
      .trn_bfn_rd1_valid(trn_bfn_rd1_valid),
      .trn_bfn_w2d_row  (trn_bfn_w2d_row),
      .trn_bfn_w1d_row  (trn_bfn_w1d_row),
      .trn_bfn_bst_we   (trn_bfn_bst_we),
      .trn_bfn_bst_wrow (trn_bfn_bst_wrow),
      .trn_bfn_bst_wdata(trn_bfn_bst_wdata),
      .trn_bfn_bst_wmask(trn_bfn_bst_wmask),
      .trn_bfn_w2d_we   (trn_bfn_w2d_we),
      .trn_bfn_w2d_wrow (trn_bfn_w2d_wrow),
      .trn_bfn_w2d_wdata(trn_bfn_w2d_wdata),
      .trn_bfn_w1d_we   (trn_bfn_w1d_we),
      .trn_bfn_w1d_wrow (trn_bfn_w1d_wrow),
      .trn_bfn_w1d_wdata(trn_bfn_w1d_wdata),
      .bfn_wread_p1     (bfn_wread_p1),
      .bfn_rd0_grant    (bfn_rd0_grant),
      .bfn_rd1_grant    (bfn_rd1_grant),
      .bfn_bst_rdata    (bfn_bst_rdata),
      .bfn_w2d_rdata    (bfn_w2d_rdata),
      .bfn_w1d_rdata    (bfn_w1d_rdata)
  );

  assign bfn_bst_rdata_tr = bfn_bst_rdata;
  assign bfn_w2d_rdata_tr = bfn_w2d_rdata;
  assign bfn_w1d_rdata_tr = bfn_w1d_rdata;

  // ===========================================================================
  // P1 statuses and stage register
  // ===========================================================================

  assign bfn_status_p1[1:0] = bfn_read_p1 ? bfn_bst_rdata[2*btb_s0_off_p1+:2] : AKB_ST_UNSEEN;
  assign bfn_status_p1[3:2] = bfn_read_p1 ? bfn_bst_rdata[2*btb_s1_off_p1+:2] : AKB_ST_UNSEEN;

  reg                    bfn_neural_p2;
  reg [             3:0] bfn_status_p2;
  reg [AKB_UNFILT_W-1:0] bfn_ghist_p2;
  reg [    RS_DEPTH-1:0] bfn_rs_valid_p2;
  reg [    RS_DEPTH-1:0] bfn_rs_out_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bfn_neural_p2 <= 1'b0;
      bfn_status_p2 <= {2{AKB_ST_UNSEEN}};
    end else begin
      bfn_neural_p2 <= bfn_wread_p1;
      bfn_status_p2 <= bfn_status_p1;
    end
  end

  // The weight rows reach P2 straight from the RAMs. Only the history is held.
  always @(posedge clk) begin
    if (bfn_read_p1) begin
      bfn_ghist_p2    <= hist_ghist_p1;
      bfn_rs_valid_p2 <= hist_rs_valid_p1;
      bfn_rs_out_p2   <= hist_rs_out_p1;
    end
  end

  // ===========================================================================
  // P2 terms and first carry-save levels
  // ===========================================================================
  // A term with a -1 factor enters as the inverted weight. The +1 that completes
  // its negation is one bit of bfn_ones_p2, ordered as the 11 global outcomes
  // and then the stack depths. Both slots share the bits.

  wire [   ONES-1:0] bfn_ones_p2 = {bfn_rs_valid_p2 & ~bfn_rs_out_p2, ~bfn_ghist_p2};

  reg  [P3_ONES-1:0] bfn_ones_p3;
  reg  [        3:0] bfn_status_p3_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bfn_status_p3_q <= {2{AKB_ST_UNSEEN}};
    end else begin
      bfn_status_p3_q <= bfn_status_p2;
    end
  end

  // A block without a weight read leaves P3 with a sum of zero
  always @(posedge clk) begin
    bfn_ones_p3 <= bfn_neural_p2 ? bfn_ones_p2[ONES-1:P2_ONES] : {P3_ONES{1'b0}};
  end

  assign bfn_status_p3 = bfn_status_p3_q;

  wire [AKB_SLOTS-1:0] bfn_negative_p3;

  genvar slot;
  genvar term;

  generate
    for (slot = 0; slot < AKB_SLOTS; slot = slot + 1) begin : g_slot
      wire [     TERMS*AKB_SUM_W-1:0] bfn_terms_p2;
      wire [P2_VECTORS*AKB_SUM_W-1:0] bfn_vectors_p2;
      reg  [P2_VECTORS*AKB_SUM_W-1:0] bfn_vectors_p3;
      wire [         2*AKB_SUM_W-1:0] bfn_pair_p3;
      wire [           AKB_SUM_W-1:0] bfn_sum;

      // Bias
      assign bfn_terms_p2[AKB_SUM_W-1:0] = extend_weight(bfn_w2d_rdata[slot*SLOT_W2D_BITS+:AKB_W_W]);

      // Unfiltered outcomes
      for (term = 1; term < AKB_W2D_TERMS; term = term + 1) begin : g_w2d
        wire [AKB_W_W-1:0] bfn_weight = bfn_w2d_rdata[slot*SLOT_W2D_BITS+term*AKB_W_W+:AKB_W_W];

        assign bfn_terms_p2[term*AKB_SUM_W+:AKB_SUM_W] = extend_weight(
            bfn_ghist_p2[term-1] ? bfn_weight : ~bfn_weight
        );
      end

      // Recency stack depths
      for (term = 0; term < RS_DEPTH; term = term + 1) begin : g_w1d
        wire [AKB_W_W-1:0] bfn_weight = bfn_w1d_rdata[term*AKB_W1D_ROW_BITS+slot*AKB_W_W+:AKB_W_W];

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
        bfn_vectors_p3 <= bfn_neural_p2 ? bfn_vectors_p2 : {(P2_VECTORS * AKB_SUM_W) {1'b0}};
      end

      // =======================================================================
      // P3 last carry-save levels and final add
      // =======================================================================

      akb_bfn_csa #(
          .IN_COUNT (P2_VECTORS),
          .OUT_COUNT(2),
          .WIDTH    (AKB_SUM_W)
      ) u_csa_p3 (
          .bfn_terms  (bfn_vectors_p3),
          .bfn_ones   (bfn_ones_p3[P3_ONES-2:0]),
          .bfn_vectors(bfn_pair_p3)
      );

      assign bfn_sum = bfn_pair_p3[AKB_SUM_W-1:0] + bfn_pair_p3[2*AKB_SUM_W-1:AKB_SUM_W] +
                       {{(AKB_SUM_W - 1) {1'b0}}, bfn_ones_p3[P3_ONES-1]};

      assign bfn_sum_p3[slot*AKB_SUM_W+:AKB_SUM_W] = bfn_sum;
      assign bfn_negative_p3[slot] = bfn_sum[AKB_SUM_W-1];
    end
  endgenerate

  // ===========================================================================
  // P3 direction selection
  // ===========================================================================

  akb_bfn_select u_select (
      .ctl_level      (ctl_level),
      .bfn_status_p3  (bfn_status_p3_q),
      .bfn_negative_p3(bfn_negative_p3),
      .pipe_btb_dir_p3(pipe_btb_dir_p3),
      .loop_use_p3    (loop_use_p3),
      .loop_pred_p3   (loop_pred_p3),
      .bfn_dir_p3     (bfn_dir_p3),
      .bfn_src_p3     (bfn_src_p3)
  );

  // ===========================================================================
  // Threshold and training count
  // ===========================================================================
  // Both are held at their reset values for the whole sweep, which leaves the
  // same state as a clear at its start because no job runs during a sweep.

  reg [AKB_THETA_W-1:0] bfn_theta_q;
  reg [   AKB_TC_W-1:0] bfn_tc_q;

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
