// =============================================================================
// akb_bfn_chk.sv
// Bound checker for the neural direction predictor
// =============================================================================

module akb_bfn_chk #(
    parameter int RS_DEPTH = 36
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [           1:0] ctl_level,
    input logic                  ctl_sweep,
    input logic [           1:0] bfn_read_p0,
    input logic [           1:0] bfn_half_p0,
    input logic [           1:0] bfn_half_read_p0,
    input logic [           1:0] bfn_read_p1,
    input logic [           1:0] bfn_half_p1,
    input logic [           1:0] bfn_neural_p1,
    input logic                  bfn_wread_p1,
    input logic [           1:0] bfn_neural_p2,
    input logic [           1:0] bfn_a_shift_p1,
    input logic [           3:0] bfn_w1d_lane_p1,
    input logic [           7:0] pipe_off_p0,
    input logic [          63:0] bfn_bst_rdata_p1,
    input logic [          13:0] bfn_half_row_p0,
    input logic [          13:0] bfn_half_w2d_p1,
    input logic [RS_DEPTH*6-1:0] bfn_w1d_word_p1,
    input logic [           3:0] pipe_btb_dir_p3,
    input logic [           3:0] loop_use_p3,
    input logic [           3:0] loop_pred_p3,
    input logic [           7:0] sc_sign_p3,
    input logic [           7:0] sc_conf_p3,
    input logic                  ctl_sc_en,
    input logic                  trn_bfn_rd0_valid,
    input logic [           1:0] trn_bfn_bst_rvalid,
    input logic [          15:0] trn_bfn_bst_row,
    input logic                  trn_bfn_rd1_valid,
    input logic [           1:0] trn_bfn_w2d_rvalid,
    input logic [          15:0] trn_bfn_w2d_row,
    input logic [           1:0] trn_bfn_bst_we,
    input logic [          15:0] trn_bfn_bst_wrow,
    input logic [           1:0] trn_bfn_w2d_we,
    input logic [          15:0] trn_bfn_w2d_wrow,
    input logic [  RS_DEPTH-1:0] trn_bfn_w1d_we,
    input logic [RS_DEPTH*6-1:0] trn_bfn_w1d_wword,
    input logic [RS_DEPTH*4-1:0] trn_bfn_w1d_wmask,
    input logic                  trn_bfn_theta_we,
    input logic [           7:0] trn_bfn_theta,
    input logic [           5:0] trn_bfn_tc,
    input logic [           7:0] bfn_status_p1,
    input logic [           3:0] bfn_dir_p3,
    input logic [           7:0] bfn_src_p3,
    input logic [           7:0] bfn_status_p3,
    input logic [          51:0] bfn_sum_p3,
    input logic [           3:0] bfn_scs_p3,
    input logic [           3:0] bfn_scc_p3,
    input logic [           3:0] bfn_scf_p3,
    input logic [           7:0] bfn_theta,
    input logic [           5:0] bfn_tc,
    input logic                  bfn_rd0_grant,
    input logic                  bfn_rd1_grant
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "akb_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam int TERMS = AKB_W2D_TERMS + RS_DEPTH;
  localparam int SUM_MIN = AKB_W_MIN * TERMS;
  localparam int SUM_MAX = AKB_W_MAX + (AKB_W_MAX + 1) * (TERMS - 1);
  localparam int SUMS = AKB_LANES * AKB_SLOTS;

  default clocking chk_cb @(posedge clk);
  endclocking

  // Reset enters the checker as a sampled disable as well as an async reset
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  logic chk_table_write;
  logic chk_past_valid;
  logic [1:0] chk_job_bst_half;

  assign chk_table_write = (|trn_bfn_bst_we) | (|trn_bfn_w2d_we) | (|trn_bfn_w1d_we);

  always_comb begin
    chk_job_bst_half = '0;
    for (int lane = 0; lane < AKB_LANES; lane++) begin
      if (trn_bfn_bst_rvalid[lane]) chk_job_bst_half[trn_bfn_bst_row[8*lane]] = 1'b1;
    end
  end

  // Two clean cycles after reset before the stage pipeline is compared
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_past_valid <= 1'b0;
    end else begin
      chk_past_valid <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Halves of a pair and of a job
  // ---------------------------------------------------------------------------

  ap_pair_halves :
  assert property (bfn_read_p0 == 2'b11 |-> bfn_half_p0[0] != bfn_half_p0[1])
  else $error("both blocks of a pair in one half");

  ap_job_bst_halves :
  assert property (trn_bfn_rd0_valid && trn_bfn_bst_rvalid == 2'b11 |->
      trn_bfn_bst_row[0] != trn_bfn_bst_row[8])
  else $error("both status rows of a job in one half");

  ap_job_w2d_halves :
  assert property (trn_bfn_rd1_valid && trn_bfn_w2d_rvalid == 2'b11 |->
      trn_bfn_w2d_row[0] != trn_bfn_w2d_row[8])
  else $error("both 2D rows of a job in one half");

  ap_bst_write_halves :
  assert property (trn_bfn_bst_we == 2'b11 |-> trn_bfn_bst_wrow[0] != trn_bfn_bst_wrow[8])
  else $error("both status writes in one half");

  ap_w2d_write_halves :
  assert property (trn_bfn_w2d_we == 2'b11 |-> trn_bfn_w2d_wrow[0] != trn_bfn_w2d_wrow[8])
  else $error("both 2D writes in one half");

  ap_read_lanes :
  assert property (trn_bfn_rd0_valid |-> trn_bfn_bst_rvalid != 2'b00)
  else $error("status read without a row");

  // ---------------------------------------------------------------------------
  // Read grants
  // ---------------------------------------------------------------------------

  ap_rd0_grant_idle :
  assert property (bfn_rd0_grant |-> (chk_job_bst_half & bfn_half_read_p0) == 2'b00)
  else $error("status grant on a half that P0 reads");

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
  assert property (trn_bfn_rd0_valid && (chk_job_bst_half & bfn_half_read_p0) == 2'b00 &&
      !ctl_sweep |-> bfn_rd0_grant)
  else $error("free status halves withheld");

  ap_rd1_grant_given :
  assert property (trn_bfn_rd1_valid && !bfn_wread_p1 && !ctl_sweep |-> bfn_rd1_grant)
  else $error("idle weight read port withheld");

  ap_grant_sweep :
  assert property (ctl_sweep |-> !bfn_rd0_grant && !bfn_rd1_grant)
  else $error("read grant during the sweep");

  ap_half_read :
  assert property (bfn_half_read_p0 == {
    |(bfn_read_p0 & bfn_half_p0), |(bfn_read_p0 & ~bfn_half_p0)
  })
  else $error("status half read by no block");

  // ---------------------------------------------------------------------------
  // Weight read decision
  // ---------------------------------------------------------------------------

  // Start offset of each P1 block and a NON_BIASED status from it on
  logic [7:0] chk_start_p1;
  logic [1:0] chk_usable_p1;

  always_ff @(posedge clk) begin
    chk_start_p1 <= pipe_off_p0;
  end

  always_comb begin
    chk_usable_p1 = 2'b00;
    for (int lane = 0; lane < AKB_LANES; lane++) begin
      for (int offset = 0; offset < 16; offset++) begin
        if (offset >= int'(chk_start_p1[4*lane+:4]) &&
            bfn_bst_rdata_p1[32*lane+2*offset+:2] == AKB_ST_NON_BIASED)
          chk_usable_p1[lane] = 1'b1;
      end
    end
  end

  ap_neural_rule :
  assert property (chk_past_valid |-> bfn_neural_p1 == (bfn_read_p1 & chk_usable_p1))
  else $error("P1 weight use does not follow the status row of the block");

  ap_wread_rule :
  assert property (bfn_wread_p1 == |bfn_neural_p1)
  else $error("pair weight read differs from the blocks' use");

  ap_neural_p2 :
  assert property (chk_past_valid |=> bfn_neural_p2 == $past(bfn_neural_p1))
  else $error("sum kept for a block without a weight read");

  ap_lane1_alone :
  assert property (bfn_read_p1[1] |-> bfn_read_p1[0])
  else $error("B read without A");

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

  logic chk_w1d_empty;

  always_comb begin
    chk_w1d_empty = 1'b0;
    for (int bank = 0; bank < RS_DEPTH; bank++) begin
      if (trn_bfn_w1d_we[bank] && trn_bfn_w1d_wmask[4*bank+:4] == 4'b0000) chk_w1d_empty = 1'b1;
    end
  end

  ap_w1d_mask :
  assert property (!chk_w1d_empty)
  else $error("1D write without a row");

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

  ap_status_carry :
  assert property (chk_past_valid && $past(
      chk_past_valid
  ) |-> ##0 bfn_status_p3 == $past(
      bfn_status_p1, 2
  ))
  else $error("status not carried from P1 to P3");

  for (genvar lane = 0; lane < AKB_LANES; lane++) begin : g_lane
    ap_status_p1_unread :
    assert property (!bfn_read_p1[lane] |-> bfn_status_p1[4*lane+:4] == {2{AKB_ST_UNSEEN}})
    else $error("lane %0d: status of a block without a read", lane);

    ap_sum_unread :
    assert property (!bfn_neural_p2[lane] |=> bfn_sum_p3[26*lane+:26] == '0)
    else $error("lane %0d: sum of a block without a read", lane);
  end

  // ---------------------------------------------------------------------------
  // Direction selection
  // ---------------------------------------------------------------------------

  for (genvar slot = 0; slot < SUMS; slot++) begin : g_slot
    logic [1:0] chk_status;
    logic [1:0] chk_src;
    int         chk_sum;

    assign chk_status = bfn_status_p3[2*slot+:2];
    assign chk_src    = bfn_src_p3[2*slot+:2];
    assign chk_sum    = int'($signed(bfn_sum_p3[13*slot+:13]));

    // Neural direction d, its SC bits and the low-confidence test
    logic chk_d;
    logic chk_low;
    logic chk_non_biased;

    assign chk_d = (chk_sum >= 0);
    assign chk_low = (chk_sum <= int'(bfn_theta)) && (chk_sum >= -int'(bfn_theta));
    assign chk_non_biased = ctl_level != AKB_LVL_BASE && chk_status == AKB_ST_NON_BIASED;

    ap_sum_range :
    assert property (chk_sum >= SUM_MIN && chk_sum <= SUM_MAX)
    else $error("slot %0d: sum outside the range of its terms", slot);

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
        chk_status == AKB_ST_NON_BIASED && bfn_dir_p3[slot] == (chk_d ^ bfn_scf_p3[slot]))
    else $error("slot %0d: neural rule broken", slot);

    ap_sc_row :
    assert property (chk_src == AKB_SRC_NEURAL && ctl_sc_en && chk_low && sc_conf_p3[2*slot+chk_d] |->
        bfn_dir_p3[slot] == sc_sign_p3[2*slot+chk_d])
    else $error("slot %0d: SC row broken", slot);

    ap_sc_change :
    assert property (bfn_scf_p3[slot] |-> chk_src == AKB_SRC_NEURAL && ctl_sc_en && chk_low &&
        bfn_scc_p3[slot] && bfn_scs_p3[slot] != chk_d)
    else $error("slot %0d: SC change without its rule", slot);

    ap_sc_bits :
    assert property (bfn_scs_p3[slot] == (chk_non_biased && sc_sign_p3[2*slot+chk_d]) &&
        bfn_scc_p3[slot] == (chk_non_biased && sc_conf_p3[2*slot+chk_d]))
    else $error("slot %0d: recorded SC bits are not those of the neural direction", slot);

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
        bfn_wread_p1,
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

  // A training write and a prediction read of the same RAM word
  logic chk_row_conflict;

  always_comb begin
    chk_row_conflict = 1'b0;
    for (int lane = 0; lane < AKB_LANES; lane++) begin
      for (int half = 0; half < 2; half++) begin
        if (bfn_half_read_p0[half] && trn_bfn_bst_we[lane] && trn_bfn_bst_wrow[8*lane] == half[0] &&
            bfn_half_row_p0[7*half+1+:6] == trn_bfn_bst_wrow[8*lane+2+:6])
          chk_row_conflict = 1'b1;
        if (bfn_neural_p1 != 2'b00 && trn_bfn_w2d_we[lane] && trn_bfn_w2d_wrow[8*lane] == half[0] &&
            bfn_half_w2d_p1[7*half+:7] == trn_bfn_w2d_wrow[8*lane+1+:7])
          chk_row_conflict = 1'b1;
      end
    end
    for (int bank = 0; bank < RS_DEPTH; bank++) begin
      if (bfn_wread_p1 && trn_bfn_w1d_we[bank] &&
          bfn_w1d_word_p1[bank*6+:6] == trn_bfn_w1d_wword[bank*6+:6])
        chk_row_conflict = 1'b1;
    end
  end

  cp_pair_neural :
  cover property (bfn_neural_p1 == 2'b11);

  cp_both_non_biased :
  cover property ((bfn_neural_p1[0] && bfn_status_p1[3:0] == {2{AKB_ST_NON_BIASED}}) ||
                  (bfn_neural_p1[1] && bfn_status_p1[7:4] == {2{AKB_ST_NON_BIASED}}));

  cp_shared_w1d_row :
  cover property (bfn_neural_p1 == 2'b11 && bfn_w1d_lane_p1[1:0] == bfn_w1d_lane_p1[3:2]);

  cp_b_shifted :
  cover property (bfn_neural_p1[1] && bfn_a_shift_p1 == 2'b11);

  cp_train_row_conflict :
  cover property (!ctl_sweep && chk_row_conflict);

  cp_status_grant_beside_p0 :
  cover property (bfn_rd0_grant && bfn_half_read_p0 != 2'b00);

  cp_status_grant_refused :
  cover property (trn_bfn_rd0_valid && !bfn_rd0_grant && bfn_half_read_p0 != 2'b11);

  cp_weight_read_skipped :
  cover property (bfn_read_p1 != 2'b00 && !bfn_wread_p1 && bfn_rd1_grant);

  // A weight read for a NON_BIASED status that no slot of the block uses
  cp_weight_read_unused :
  cover property (bfn_neural_p1[0] && bfn_status_p1[1:0] != AKB_ST_NON_BIASED &&
      bfn_status_p1[3:2] != AKB_ST_NON_BIASED);

  cp_sc_change :
  cover property (bfn_scf_p3 != 4'b0000);

  cp_sc_kept :
  cover property (ctl_sc_en && bfn_scc_p3 != 4'b0000 && bfn_scf_p3 == 4'b0000);

endmodule
