// =============================================================================
// akb_train_chk.sv
// Bound checker for the training unit
// =============================================================================

module akb_train_chk #(
    parameter int RS_DEPTH = 36
) (
    input logic                clk,
    input logic                rst_n,
    input logic                ctl_sweep,
    input logic                ftq_rt_valid,
    input logic                bfn_rd0_grant,
    input logic                bfn_rd1_grant,
    input logic                btb_wr_ready,
    input logic                ind_wr_ready,
    input logic                trn_level_high,
    input logic                trn_empty,
    input logic                trn_drop,
    input logic                trn_bfn_rd0_valid,
    input logic [         7:0] trn_bfn_bst_row,
    input logic                trn_bfn_rd1_valid,
    input logic [         7:0] trn_bfn_w2d_row,
    input logic [RS_DEPTH*8-1:0] trn_bfn_w1d_row,
    input logic                trn_bfn_bst_we,
    input logic                trn_bfn_w2d_we,
    input logic [RS_DEPTH-1:0] trn_bfn_w1d_we,
    input logic                trn_bfn_theta_we,
    input logic                trn_loop_valid,
    input logic [         1:0] trn_loop_slot_valid,
    input logic                trn_btb_valid,
    input logic [         8:0] trn_btb_set,
    input logic [         1:0] trn_btb_way,
    input logic                trn_btb_alloc,
    input logic [        63:0] trn_btb_entry,
    input logic                trn_btb_s1_new,
    input logic [        46:0] trn_btb_s1_target,
    input logic                trn_ind_valid,
    input logic [         8:0] trn_ind_idx,
    input logic [        33:0] trn_ind_entry,
    input logic [        15:0] trn_events,
    input logic                trn_commit_valid,
    input logic                trn_bld_valid_b2,
    input logic                trn_a_valid,
    input logic                trn_b_valid,
    input logic                trn_a_pop,
    input logic                trn_b_pop,
    input logic                trn_post_valid,
    input logic                trn_post_leave,
    input logic                trn_valid_b1,
    input logic [         4:0] trn_pend_cnt,
    input logic [         4:0] trn_post_cnt,
    input logic [         3:0] trn_a_idx,
    input logic [         3:0] trn_a_copy,
    input logic [        15:0] trn_a_hot,
    input logic [        15:0] trn_used,
    input logic                trn_fly0,
    input logic                trn_fly1,
    input logic                trn_push,
    input logic [         3:0] trn_new_idx,
    input logic [         3:0] trn_b_idx,
    input logic                trn_a_need0,
    input logic                trn_a_need1,
    input logic                trn_b_need0,
    input logic                trn_b_need1,
    input logic [         7:0] trn_a_bst_row,
    input logic [         7:0] trn_b_bst_row,
    input logic [         7:0] trn_a_w2d_row,
    input logic [         7:0] trn_b_w2d_row,
    input logic [RS_DEPTH*8-1:0] trn_a_w1d_row,
    input logic [RS_DEPTH*8-1:0] trn_b_w1d_row
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "akb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  default clocking chk_cb @(posedge clk);
  endclocking

  // The ghost counters reset asynchronously like the design, and the same
  // reset disables the properties
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  localparam int JOBS = 16;

  logic [5:0] chk_held;
  assign chk_held = 6'(trn_pend_cnt) + 6'(trn_post_cnt);

  // --------------------------------------------------------------------------
  // Buffer occupancy
  // --------------------------------------------------------------------------

  ap_held_max :
  assert property (chk_held <= 6'(JOBS))
  else $error("update buffer holds %0d jobs", chk_held);

  ap_used :
  assert property ($countones(trn_used) == 32'(chk_held))
  else $error("used records do not match the queues");

  // --------------------------------------------------------------------------
  // Read window
  // --------------------------------------------------------------------------
  // A ghost bit per buffer entry records a grant given in an earlier cycle.
  // Each port serves the oldest job when it still needs the port, else the
  // next one.

  logic [JOBS-1:0] chk_got0_q;
  logic [JOBS-1:0] chk_got1_q;
  logic            chk_a_want0;
  logic            chk_a_want1;
  logic            chk_b_want0;
  logic            chk_b_want1;
  logic            chk_a_wait;
  logic [     3:0] chk_serve0;
  logic [     3:0] chk_serve1;
  logic [JOBS-1:0] chk_clear;

  assign chk_a_want0 = trn_a_valid && trn_a_need0 && !chk_got0_q[trn_a_idx];
  assign chk_a_want1 = trn_a_valid && trn_a_need1 && !chk_got1_q[trn_a_idx];
  assign chk_b_want0 = trn_b_valid && trn_b_need0 && !chk_got0_q[trn_b_idx];
  assign chk_b_want1 = trn_b_valid && trn_b_need1 && !chk_got1_q[trn_b_idx];
  assign chk_a_wait  = chk_a_want0 || chk_a_want1;
  assign chk_serve0  = chk_a_want0 ? trn_a_idx : trn_b_idx;
  assign chk_serve1  = chk_a_want1 ? trn_a_idx : trn_b_idx;
  assign chk_clear   = trn_push ? (JOBS'(1) << trn_new_idx) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_got0_q <= '0;
      chk_got1_q <= '0;
    end else begin
      chk_got0_q <= (chk_got0_q | (bfn_rd0_grant ? (JOBS'(1) << chk_serve0) : '0)) & ~chk_clear;
      chk_got1_q <= (chk_got1_q | (bfn_rd1_grant ? (JOBS'(1) << chk_serve1) : '0)) & ~chk_clear;
    end
  end

  ap_rd0_request :
  assert property (trn_bfn_rd0_valid == (chk_a_want0 || chk_b_want0))
  else $error("status read request does not match the window");

  ap_rd1_request :
  assert property (trn_bfn_rd1_valid == (chk_a_want1 || chk_b_want1))
  else $error("weight read request does not match the window");

  ap_rd0_order :
  assert property (trn_bfn_rd0_valid |->
      trn_bfn_bst_row == (chk_a_want0 ? trn_a_bst_row : trn_b_bst_row))
  else $error("status read for the wrong job of the window");

  ap_rd1_order :
  assert property (trn_bfn_rd1_valid |->
      trn_bfn_w2d_row == (chk_a_want1 ? trn_a_w2d_row : trn_b_w2d_row) &&
      trn_bfn_w1d_row == (chk_a_want1 ? trn_a_w1d_row : trn_b_w1d_row))
  else $error("weight read for the wrong job of the window");

  ap_commit_rule :
  assert property (trn_commit_valid == (trn_a_valid && !chk_a_wait))
  else $error("commit does not follow the reads of the oldest job");

  ap_level_high :
  assert property (trn_level_high == (chk_held >= 6'(AKB_TRAIN_SLOT_LEVEL) && chk_a_wait))
  else $error("trn_level_high does not follow the level rule");

  ap_empty :
  assert property (trn_empty |-> !trn_a_valid && !trn_post_valid && !trn_bfn_rd0_valid
                   && !trn_bfn_rd1_valid && !trn_btb_valid && !trn_ind_valid && !trn_commit_valid)
  else $error("work left while trn_empty is high");

  ap_window :
  assert property ((trn_a_valid == (trn_pend_cnt != 0)) && (trn_b_valid == (trn_pend_cnt > 1)))
  else $error("window does not match the pending queue");

  // --------------------------------------------------------------------------
  // Drop
  // --------------------------------------------------------------------------

  ap_drop_full :
  assert property (trn_drop |-> trn_bld_valid_b2 && (chk_held == 6'(JOBS)))
  else $error("drop without a new job at a full buffer");

  ap_drop_b :
  assert property (trn_b_pop |-> trn_commit_valid && trn_drop)
  else $error("second job left without a commit and a drop");

  ap_drop_one :
  assert property (trn_drop && !trn_commit_valid && trn_a_valid |-> trn_a_pop)
  else $error("oldest uncommitted job kept at a drop");

  ap_events :
  assert property ((trn_events[AKB_EV_JOB_CREATED] == trn_bld_valid_b2)
                   && (trn_events[AKB_EV_JOB_DROPPED] == trn_drop)
                   && ((trn_events & ~(16'd1 << AKB_EV_JOB_CREATED)
                        & ~(16'd1 << AKB_EV_JOB_DROPPED)) == 16'd0))
  else $error("training events do not match creation and drop");

  // Every job pushed leaves the pending queue once, by commit or drop
  logic        chk_drop_new;
  logic [31:0] chk_pushed_q;
  logic [31:0] chk_popped_q;

  assign chk_drop_new = trn_drop && !(trn_a_pop && !trn_commit_valid) && !trn_b_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_pushed_q <= '0;
      chk_popped_q <= '0;
    end else begin
      chk_pushed_q <= chk_pushed_q + 32'(trn_bld_valid_b2 && !chk_drop_new);
      chk_popped_q <= chk_popped_q + 32'(trn_a_pop) + 32'(trn_b_pop);
    end
  end

  ap_conserve :
  assert property (chk_pushed_q - chk_popped_q == 32'(trn_pend_cnt))
  else $error("pending queue lost or duplicated a job");

  // --------------------------------------------------------------------------
  // Atomic commit
  // --------------------------------------------------------------------------

  ap_commit_head :
  assert property (trn_commit_valid |-> trn_a_valid && trn_a_pop)
  else $error("commit without an oldest job");

  ap_writes_commit :
  assert property (trn_bfn_bst_we || trn_bfn_w2d_we || (|trn_bfn_w1d_we) || trn_bfn_theta_we
                   || trn_loop_valid |-> trn_commit_valid)
  else $error("table write outside a commit");

  ap_w1d_with_w2d :
  assert property ((|trn_bfn_w1d_we) |-> trn_bfn_w2d_we && trn_bfn_theta_we)
  else $error("1D write without the rest of its job");

  ap_w2d_with_theta :
  assert property (trn_bfn_w2d_we == trn_bfn_theta_we)
  else $error("2D and threshold writes differ");

  ap_loop_slots :
  assert property (trn_loop_valid == (trn_loop_slot_valid != 2'b00))
  else $error("loop valid does not match its slots");

  // --------------------------------------------------------------------------
  // Read ports
  // --------------------------------------------------------------------------

  am_grant0 :
  assume property (bfn_rd0_grant |-> trn_bfn_rd0_valid);

  am_grant1 :
  assume property (bfn_rd1_grant |-> trn_bfn_rd1_valid);

  ap_fly0 :
  assert property (trn_fly0 |-> $past(bfn_rd0_grant))
  else $error("status read data taken without a grant");

  ap_fly1 :
  assert property (trn_fly1 |-> $past(bfn_rd1_grant))
  else $error("weight read data taken without a grant");

  ap_rows_known :
  assert property ((trn_bfn_rd0_valid |-> !$isunknown(trn_bfn_bst_row)) and
      (trn_bfn_rd1_valid |-> !$isunknown({trn_bfn_w2d_row, trn_bfn_w1d_row})))
  else $error("read row unknown");

  // --------------------------------------------------------------------------
  // BTB and indirect write handshakes
  // --------------------------------------------------------------------------

  ap_btb_hold :
  assert property (trn_btb_valid && !btb_wr_ready |=> trn_btb_valid && $stable(
      {trn_btb_set, trn_btb_way, trn_btb_alloc, trn_btb_entry, trn_btb_s1_new, trn_btb_s1_target}
  ))
  else $error("BTB write withdrawn or changed before it was taken");

  ap_ind_hold :
  assert property (trn_ind_valid && !ind_wr_ready |=> trn_ind_valid && $stable(
      {trn_ind_idx, trn_ind_entry}
  ))
  else $error("indirect write withdrawn or changed before it was taken");

  ap_a_copy :
  assert property (trn_pend_cnt != 0 |-> trn_a_copy == trn_a_idx)
  else $error("copy of the oldest job's index %0d differs from %0d", trn_a_copy, trn_a_idx);

  ap_a_hot :
  assert property (trn_pend_cnt != 0 |-> trn_a_hot == (16'd1 << trn_a_idx))
  else $error("one-hot copy %h of the oldest job's index differs from %0d", trn_a_hot, trn_a_idx);

  ap_post_leave :
  assert property (trn_post_leave |-> trn_post_valid)
  else $error("post queue popped while empty");

  // --------------------------------------------------------------------------
  // Sweep
  // --------------------------------------------------------------------------

  ap_sweep :
  assert property (trn_valid_b1 |-> !$past(ctl_sweep) && $past(ftq_rt_valid))
  else $error("job started during the sweep or without a retire");

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------

  cp_drop :
  cover property (trn_drop);

  cp_drop_a :
  cover property (trn_drop && trn_a_pop && !trn_commit_valid);

  cp_drop_b :
  cover property (trn_drop && trn_b_pop);

  cp_drop_new :
  cover property (trn_drop && !trn_a_pop);

  cp_read_overlap :
  cover property (trn_commit_valid && trn_b_valid && trn_bfn_rd0_valid && bfn_rd0_grant);

  cp_full :
  cover property (chk_held == 6'(JOBS));

  cp_level_without_wait :
  cover property (chk_held >= 6'(AKB_TRAIN_SLOT_LEVEL) && !trn_level_high);

  cp_weight_read_ahead :
  cover property (bfn_rd1_grant && !chk_a_want1 && chk_b_want1);

  cp_reads_both_ports :
  cover property (bfn_rd0_grant && bfn_rd1_grant);

  cp_weight_only :
  cover property (trn_bfn_w2d_we && !trn_bfn_bst_we);

  cp_loop_only :
  cover property (trn_loop_valid && !trn_bfn_bst_we && !trn_bfn_w2d_we);

endmodule
