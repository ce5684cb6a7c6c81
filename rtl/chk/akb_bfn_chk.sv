// =============================================================================
// akb_bfn_chk.sv
// Bound checker for the neural direction predictor
// =============================================================================

module akb_bfn_chk #(
    parameter int RS_DEPTH = 36
) (
    input logic                clk,
    input logic                rst_n,
    input logic [         1:0] ctl_level,
    input logic                ctl_sweep,
    input logic                bfn_read_p0,
    input logic                bfn_read_p1,
    input logic                bfn_wread_p1,
    input logic                bfn_neural_p2,
    input logic [         3:0] pipe_off_p0,
    input logic [        31:0] bfn_bst_rdata,
    input logic [         1:0] pipe_btb_dir_p3,
    input logic [         1:0] loop_use_p3,
    input logic [         1:0] loop_pred_p3,
    input logic                trn_bfn_rd0_valid,
    input logic                trn_bfn_rd1_valid,
    input logic                trn_bfn_bst_we,
    input logic                trn_bfn_w2d_we,
    input logic [RS_DEPTH-1:0] trn_bfn_w1d_we,
    input logic                trn_bfn_theta_we,
    input logic [         7:0] trn_bfn_theta,
    input logic [         5:0] trn_bfn_tc,
    input logic [         3:0] bfn_status_p1,
    input logic [         1:0] bfn_dir_p3,
    input logic [         3:0] bfn_src_p3,
    input logic [         3:0] bfn_status_p3,
    input logic [        25:0] bfn_sum_p3,
    input logic [         7:0] bfn_theta,
    input logic [         5:0] bfn_tc,
    input logic                bfn_rd0_grant,
    input logic                bfn_rd1_grant,
    input logic [         7:0] bfn_bst_row_p0,
    input logic [         7:0] bfn_w2d_row_p1,
    input logic [RS_DEPTH*8-1:0] bfn_w1d_row_p1,
    input logic [         7:0] trn_bfn_bst_wrow,
    input logic [         7:0] trn_bfn_w2d_wrow,
    input logic [RS_DEPTH*8-1:0] trn_bfn_w1d_wrow
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "akb_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam int TERMS = AKB_W2D_TERMS + RS_DEPTH;
  localparam int SUM_MIN = AKB_W_MIN * TERMS;
  localparam int SUM_MAX = AKB_W_MAX + (AKB_W_MAX + 1) * (TERMS - 1);

  default clocking chk_cb @(posedge clk);
  endclocking

  // Reset enters the checker as a sampled disable as well as an async reset
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  logic chk_table_write;
  logic chk_past_valid;
  int   chk_sum_lo;
  int   chk_sum_hi;

  assign chk_sum_lo = int'($signed(bfn_sum_p3[12:0]));
  assign chk_sum_hi = int'($signed(bfn_sum_p3[25:13]));

  assign chk_table_write = trn_bfn_bst_we | trn_bfn_w2d_we | (|trn_bfn_w1d_we);

  // Two clean cycles after reset before the stage pipeline is compared
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_past_valid <= 1'b0;
    end else begin
      chk_past_valid <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Read grants
  // ---------------------------------------------------------------------------

  ap_rd0_grant_idle :
  assert property (bfn_rd0_grant |-> !bfn_read_p0)
  else $error("status grant while P0 reads");

  ap_rd1_grant_idle :
  assert property (bfn_rd1_grant |-> !bfn_wread_p1)
  else $error("weight grant while P1 reads weights");

  ap_rd0_grant_asked :
  assert property (bfn_rd0_grant |-> trn_bfn_rd0_valid)
  else $error("status grant without a request");

  ap_rd1_grant_asked :
  assert property (bfn_rd1_grant |-> trn_bfn_rd1_valid)
  else $error("weight grant without a request");

  ap_rd0_grant_given :
  assert property (trn_bfn_rd0_valid && !bfn_read_p0 && !ctl_sweep |-> bfn_rd0_grant)
  else $error("idle status read port withheld");

  ap_rd1_grant_given :
  assert property (trn_bfn_rd1_valid && !bfn_wread_p1 && !ctl_sweep |-> bfn_rd1_grant)
  else $error("idle weight read port withheld");

  ap_grant_sweep :
  assert property (ctl_sweep |-> !bfn_rd0_grant && !bfn_rd1_grant)
  else $error("read grant during the sweep");

  // ---------------------------------------------------------------------------
  // Weight read decision
  // ---------------------------------------------------------------------------

  // Start offset of the P1 block and a NON_BIASED status from it on
  logic [3:0] chk_start_p1;
  logic       chk_usable_p1;

  always_ff @(posedge clk) begin
    chk_start_p1 <= pipe_off_p0;
  end

  always_comb begin
    chk_usable_p1 = 1'b0;
    for (int offset = 0; offset < 16; offset++) begin
      if (offset >= int'(chk_start_p1) && bfn_bst_rdata[2*offset+:2] == AKB_ST_NON_BIASED)
        chk_usable_p1 = 1'b1;
    end
  end

  ap_wread_rule :
  assert property (chk_past_valid |-> bfn_wread_p1 == (bfn_read_p1 && chk_usable_p1))
  else $error("P1 weight read does not follow the status row");

  ap_wread_neural :
  assert property (chk_past_valid |=> bfn_neural_p2 == $past(bfn_wread_p1))
  else $error("sum kept for a block without a weight read");

  // ---------------------------------------------------------------------------
  // Training inputs
  // ---------------------------------------------------------------------------

  ap_write_sweep :
  assert property (ctl_sweep |-> !chk_table_write && !trn_bfn_theta_we)
  else $error("training write during the sweep");

  ap_read_level :
  assert property (trn_bfn_rd0_valid || trn_bfn_rd1_valid |-> ctl_level != AKB_LVL_BASE)
  else $error("training read while the table clock is gated");

  ap_write_level :
  assert property (chk_table_write |-> ctl_level != AKB_LVL_BASE)
  else $error("training write while the table clock is gated");

  ap_theta_step :
  assert property (trn_bfn_theta_we |->
      (int'(trn_bfn_theta) - int'(bfn_theta) >= -1) && (int'(trn_bfn_theta) - int'(bfn_theta) <= 1))
  else $error("threshold moves by more than one");

  ap_tc_write_range :
  assert property (trn_bfn_theta_we |-> $signed(trn_bfn_tc) >= -31 && $signed(trn_bfn_tc) <= 30)
  else $error("threshold count written out of range");

  // ---------------------------------------------------------------------------
  // Threshold
  // ---------------------------------------------------------------------------

  ap_tc_range :
  assert property ($signed(bfn_tc) >= -31 && $signed(bfn_tc) <= 30)
  else $error("threshold count out of range");

  ap_sweep_theta :
  assert property (ctl_sweep |=> bfn_theta == 8'(AKB_THETA_INIT) && bfn_tc == 6'd0)
  else $error("threshold not cleared by the sweep");

  // ---------------------------------------------------------------------------
  // Statuses and sums
  // ---------------------------------------------------------------------------

  ap_status_p1_unread :
  assert property (!bfn_read_p1 |-> bfn_status_p1 == {2{AKB_ST_UNSEEN}})
  else $error("status of a block without a read");

  ap_status_carry :
  assert property (chk_past_valid && $past(
      chk_past_valid
  ) |-> ##0 bfn_status_p3 == $past(
      bfn_status_p1, 2
  ))
  else $error("status not carried from P1 to P3");

  ap_sum_unread :
  assert property (!bfn_neural_p2 |=> bfn_sum_p3 == '0)
  else $error("sum of a block without a read");

  ap_sum_range :
  assert property (chk_sum_lo >= SUM_MIN && chk_sum_lo <= SUM_MAX &&
      chk_sum_hi >= SUM_MIN && chk_sum_hi <= SUM_MAX)
  else $error("sum outside the range of its terms");

  // ---------------------------------------------------------------------------
  // Direction selection
  // ---------------------------------------------------------------------------

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    logic [1:0] chk_status;
    logic [1:0] chk_src;

    assign chk_status = bfn_status_p3[2*slot+:2];
    assign chk_src    = bfn_src_p3[2*slot+:2];

    ap_counter :
    assert property (ctl_level == AKB_LVL_BASE || chk_status == AKB_ST_UNSEEN |->
        chk_src == AKB_SRC_COUNTER && bfn_dir_p3[slot] == pipe_btb_dir_p3[slot])
    else $error("slot %0d: counter rule broken", slot);

    ap_biased :
    assert property (ctl_level != AKB_LVL_BASE &&
        (chk_status == AKB_ST_BIASED_NT || chk_status == AKB_ST_BIASED_T) |->
        chk_src == AKB_SRC_BIASED && bfn_dir_p3[slot] == (chk_status == AKB_ST_BIASED_T))
    else $error("slot %0d: biased rule broken", slot);

    ap_loop :
    assert property (chk_src == AKB_SRC_LOOP |->
        ctl_level == AKB_LVL_LOOP && loop_use_p3[slot] && bfn_dir_p3[slot] == loop_pred_p3[slot])
    else $error("slot %0d: loop rule broken", slot);

    ap_neural :
    assert property (chk_src == AKB_SRC_NEURAL |->
        chk_status == AKB_ST_NON_BIASED && bfn_dir_p3[slot] == !bfn_sum_p3[13*slot+12])
    else $error("slot %0d: neural rule broken", slot);

    ap_loop_wins :
    assert property (ctl_level == AKB_LVL_LOOP && chk_status == AKB_ST_NON_BIASED &&
        loop_use_p3[slot] |-> chk_src == AKB_SRC_LOOP)
    else $error("slot %0d: confident loop entry ignored", slot);
  end

  // ---------------------------------------------------------------------------
  // Known outputs
  // ---------------------------------------------------------------------------

  ap_known :
  assert property (!$isunknown(
      {
        bfn_rd0_grant,
        bfn_rd1_grant,
        bfn_status_p1,
        bfn_status_p3,
        bfn_dir_p3,
        bfn_src_p3,
        bfn_theta,
        bfn_tc
      }
  ))
  else $error("control output unknown");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------

  // A training write and a prediction read of the same RAM row of one bank.
  // Status rows share a RAM word in pairs.
  logic chk_row_conflict;

  always_comb begin
    chk_row_conflict = 1'b0;
    if (bfn_read_p0 && trn_bfn_bst_we && bfn_bst_row_p0[7:1] == trn_bfn_bst_wrow[7:1])
      chk_row_conflict = 1'b1;
    if (bfn_wread_p1 && trn_bfn_w2d_we && bfn_w2d_row_p1 == trn_bfn_w2d_wrow)
      chk_row_conflict = 1'b1;
    for (int bank = 0; bank < RS_DEPTH; bank++) begin
      if (bfn_wread_p1 && trn_bfn_w1d_we[bank] &&
          bfn_w1d_row_p1[bank*8+:8] == trn_bfn_w1d_wrow[bank*8+:8])
        chk_row_conflict = 1'b1;
    end
  end

  cp_both_non_biased :
  cover property (bfn_read_p1 && bfn_status_p1 == {AKB_ST_NON_BIASED, AKB_ST_NON_BIASED});

  cp_train_row_conflict :
  cover property (!ctl_sweep && chk_row_conflict);

  cp_weight_read_skipped :
  cover property (bfn_read_p1 && !bfn_wread_p1 && bfn_rd1_grant);

  // A weight read for a NON_BIASED status that no slot of the block uses
  cp_weight_read_unused :
  cover property (bfn_wread_p1 && bfn_status_p1[1:0] != AKB_ST_NON_BIASED &&
      bfn_status_p1[3:2] != AKB_ST_NON_BIASED);

endmodule
