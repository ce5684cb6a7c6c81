// =============================================================================
// akb_train_chk.sv
// Bound checker for the training unit
// =============================================================================

module akb_train_chk #(
    parameter int FTQ_DEPTH = 48,
    parameter int RS_DEPTH  = 36
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    ctl_sweep,
    input logic                    ctl_two_hart,
    input logic [             1:0] ftq_rt_valid,
    input logic                    ftq_rt_hart,
    // Lane 1 index, row bits and the masks of banks past the first are
    // not checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [            11:0] ftq_rt_idx,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [             3:0] ftq_rt_role,
    // Only the block PCs and blank bits of the entries are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [           683:0] ftq_rt_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [             1:0] ftq_bdisc_rd,
    input logic                    bfn_rd0_grant,
    input logic                    bfn_rd1_grant,
    input logic                    btb_wr_ready,
    input logic                    ind_wr_ready,
    input logic                    trn_level_high,
    input logic                    trn_a_wait,
    input logic                    trn_post_slow,
    input logic                    trn_empty,
    input logic                    trn_drop,
    input logic                    trn_bfn_rd0_valid,
    input logic [             1:0] trn_bfn_bst_rvalid,
    input logic [            15:0] trn_bfn_bst_row,
    input logic                    trn_bfn_rd1_valid,
    input logic [             1:0] trn_bfn_w2d_rvalid,
    input logic [            15:0] trn_bfn_w2d_row,
    input logic [  RS_DEPTH*6-1:0] trn_bfn_w1d_word,
    input logic [             1:0] trn_bfn_bst_we,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [            15:0] trn_bfn_bst_wrow,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [             1:0] trn_bfn_w2d_we,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [            15:0] trn_bfn_w2d_wrow,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [    RS_DEPTH-1:0] trn_bfn_w1d_we,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [  RS_DEPTH*4-1:0] trn_bfn_w1d_wmask,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    trn_bfn_theta_we,
    input logic                    trn_loop_valid,
    input logic [             3:0] trn_loop_slot_valid,
    input logic                    trn_btb_valid,
    input logic [             8:0] trn_btb_set,
    input logic [             1:0] trn_btb_way,
    input logic                    trn_btb_alloc,
    input logic [            63:0] trn_btb_entry,
    input logic [            46:0] trn_btb_pc,
    input logic                    trn_btb_s1_new,
    input logic [            46:0] trn_btb_s1_target,
    input logic                    trn_ind_valid,
    input logic [             8:0] trn_ind_idx,
    input logic [            33:0] trn_ind_entry,
    input logic [            25:0] trn_events,
    input logic [             7:0] sc_theta,
    input logic [             1:0] trn_sc_rvalid,
    input logic [            15:0] trn_sc_bias_row,
    input logic [            15:0] trn_sc_short_row,
    input logic [            15:0] trn_sc_long_row,
    input logic [             1:0] trn_sc_we,
    input logic [            15:0] trn_sc_wbias_row,
    input logic [            15:0] trn_sc_wshort_row,
    input logic [            15:0] trn_sc_wlong_row,
    input logic                    trn_sc_theta_we,
    input logic [             7:0] trn_sc_theta,
    input logic [             3:0] trn_sc_train,
    input logic [             3:0] trn_sc_taken,
    input logic                    trn_sc_held,
    input logic [            95:0] trn_sc_rows_q,
    input logic [            95:0] trn_sc_rows_live,
    input logic                    trn_commit_valid,
    input logic                    trn_bld_valid_b2,
    input logic                    trn_a_valid,
    input logic                    trn_b_valid,
    input logic                    trn_a_pop,
    input logic                    trn_b_pop,
    input logic                    trn_post_valid,
    input logic                    trn_post_leave,
    input logic [             1:0] trn_post_btb_pend,
    input logic [             1:0] trn_post_ind_pend,
    input logic                    trn_valid_b1,
    input logic [             1:0] trn_lanes_b1,
    input logic                    trn_hart_b1,
    input logic [             1:0] trn_held,
    input logic [             1:0] trn_orphan,
    // Only the block PCs of the captured lanes are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [           315:0] trn_lane0_b1,
    input logic [           315:0] trn_lane1_b1,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    trn_take_rt,
    input logic                    trn_form_rt,
    input logic [             1:0] trn_waiting,
    input logic                    trn_orphan_form,
    input logic                    trn_orphan_hart,
    input logic                    trn_skid_valid,
    input logic                    trn_skid_load,
    input logic [             4:0] trn_pend_cnt,
    input logic [             4:0] trn_post_cnt,
    input logic [             3:0] trn_a_idx,
    input logic [             3:0] trn_a_copy,
    input logic [            15:0] trn_a_hot,
    input logic [           182:0] trn_a_loop,
    // Only the loop fields of the oldest job are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [8*RS_DEPTH+709:0] trn_a_wjob,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [            15:0] trn_used,
    input logic                    trn_fly0,
    input logic                    trn_fly1,
    input logic                    trn_push,
    input logic [             3:0] trn_new_idx,
    input logic [             3:0] trn_b_idx,
    input logic                    trn_a_need0,
    input logic                    trn_a_need1,
    input logic                    trn_b_need0,
    input logic                    trn_b_need1,
    input logic [            15:0] trn_a_bst_row,
    input logic [            15:0] trn_b_bst_row,
    input logic [            15:0] trn_a_w2d_row,
    input logic [            15:0] trn_b_w2d_row,
    input logic [  RS_DEPTH*6-1:0] trn_a_w1d_word,
    input logic [  RS_DEPTH*6-1:0] trn_b_w1d_word
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "akb_defs.vh"
  `include "akb_train_job.vh"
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
      trn_bfn_w1d_word == (chk_a_want1 ? trn_a_w1d_word : trn_b_w1d_word))
  else $error("weight read for the wrong job of the window");

  ap_rvalid :
  assert property ((trn_bfn_rd0_valid == (trn_bfn_bst_rvalid != 2'b00))
                   && (trn_bfn_rd1_valid == ((trn_bfn_w2d_rvalid | trn_sc_rvalid) != 2'b00)))
  else $error("read lanes do not match the read requests");

  ap_commit_rule :
  assert property (trn_commit_valid == (trn_a_valid && !chk_a_wait))
  else $error("commit does not follow the reads of the oldest job");

  // Each write port counts the cycles in which it offered a write that was
  // refused, from its last accepted write
  logic [3:0] chk_btb_wait_q;
  logic [3:0] chk_ind_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_btb_wait_q <= '0;
      chk_ind_wait_q <= '0;
    end else begin
      chk_btb_wait_q <= (trn_btb_valid && btb_wr_ready) ? 4'd0
                      : chk_btb_wait_q + 4'((trn_btb_valid && chk_btb_wait_q < 4'd8) ? 1 : 0);
      chk_ind_wait_q <= (trn_ind_valid && ind_wr_ready) ? 4'd0
                      : chk_ind_wait_q + 4'((trn_ind_valid && chk_ind_wait_q < 4'd8) ? 1 : 0);
    end
  end

  ap_level_high :
  assert property (trn_level_high == ((chk_held >= 6'(AKB_TRAIN_SLOT_LEVEL) && chk_a_wait)
                                      || chk_btb_wait_q >= 4'd8 || chk_ind_wait_q >= 4'd8))
  else $error("trn_level_high does not follow the level rule");

  // The level leaves from a register loaded with the next state. It must
  // equal the rule formed from the design's own flags of the cycle.
  ap_level_register :
  assert property (trn_level_high == ((chk_held >= 6'(AKB_TRAIN_SLOT_LEVEL) && trn_a_wait)
                                      || trn_post_slow))
  else $error("registered trn_level_high differs from the level of the cycle's state");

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
                   && ((trn_events & ~(26'd1 << AKB_EV_JOB_CREATED) & ~(26'd1 << AKB_EV_JOB_DROPPED)
                        & ~(26'd1 << AKB_EV_SC_RIGHT) & ~(26'd1 << AKB_EV_SC_WRONG)) == 26'd0))
  else $error("training events do not match creation and drop");

  ap_sc_events :
  assert property (trn_events[AKB_EV_SC_RIGHT] || trn_events[AKB_EV_SC_WRONG] |-> ftq_rt_valid[0])
  else $error("corrector event without a retire");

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
  assert property ((|trn_bfn_bst_we) || (|trn_bfn_w2d_we) || (|trn_bfn_w1d_we) || trn_bfn_theta_we
                   || trn_loop_valid |-> trn_commit_valid)
  else $error("table write outside a commit");

  ap_w1d_with_w2d :
  assert property ((|trn_bfn_w1d_we) |-> (|trn_bfn_w2d_we) && trn_bfn_theta_we)
  else $error("1D write without the rest of its job");

  ap_w1d_mask :
  assert property ((|trn_bfn_w1d_we) |-> trn_bfn_w1d_wmask[3:0] != 4'd0
                   && $countones(trn_bfn_w1d_wmask[3:0]) <= 2)
  else $error("1D write mask does not name the rows of the pair");

  ap_w2d_with_theta :
  assert property ((trn_bfn_w2d_we != 2'b00) == trn_bfn_theta_we)
  else $error("2D and threshold writes differ");

  // --------------------------------------------------------------------------
  // Corrector writes
  // --------------------------------------------------------------------------

  ap_sc_writes_commit :
  assert property ((|trn_sc_we) || trn_sc_theta_we |-> trn_commit_valid)
  else $error("corrector write outside a commit");

  ap_sc_theta_with_rows :
  assert property ((trn_sc_we != 2'b00) == trn_sc_theta_we)
  else $error("corrector row and threshold writes differ");

  ap_sc_theta_step :
  assert property (trn_sc_theta_we |-> (trn_sc_theta == sc_theta)
                   || ((sc_theta != 8'd255) && (trn_sc_theta == sc_theta + 8'd1))
                   || ((sc_theta != 8'd0) && (trn_sc_theta == sc_theta - 8'd1)))
  else $error("corrector threshold moved by more than one");

  // Each lane writes the bias row of its 2D row and short and long rows in
  // the same half
  ap_sc_rows :
  assert property ((trn_sc_wbias_row == trn_bfn_w2d_wrow)
                   && (!trn_sc_we[0] || ((trn_sc_wshort_row[0] == trn_sc_wbias_row[0])
                                         && (trn_sc_wlong_row[0] == trn_sc_wbias_row[0])))
                   && (!trn_sc_we[1] || ((trn_sc_wshort_row[8] == trn_sc_wbias_row[8])
                                         && (trn_sc_wlong_row[8] == trn_sc_wbias_row[8]))))
  else $error("corrector rows of a lane outside its half");

  ap_sc_write_halves :
  assert property ((&trn_sc_we) |-> trn_sc_wbias_row[0] != trn_sc_wbias_row[8])
  else $error("two corrector row writes of one commit in one half");

  ap_sc_read :
  assert property ((trn_sc_rvalid != 2'b00) |-> trn_bfn_rd1_valid
                   && (trn_sc_bias_row == trn_bfn_w2d_row)
                   && !$isunknown({trn_sc_short_row, trn_sc_long_row}))
  else $error("corrector read outside the weight read of its job");

  cp_sc_pair_write :
  cover property (&trn_sc_we);

  cp_sc_only_job :
  cover property (trn_commit_valid && trn_sc_theta_we && (trn_bfn_bst_we == 2'b00)
                  && !trn_bfn_theta_we && !trn_loop_valid);

  // A short counter of a training slot already at the limit of its step
  logic [95:0] chk_sc_rows;
  logic        chk_sc_saturate;

  assign chk_sc_rows = trn_sc_held ? trn_sc_rows_q : trn_sc_rows_live;

  always_comb begin
    chk_sc_saturate = 1'b0;
    for (int slot = 0; slot < 4; slot++) begin
      if (trn_sc_train[slot]
          && ((trn_sc_taken[slot] && (chk_sc_rows[48+slot*6+:6] == 6'sd31))
              || (!trn_sc_taken[slot] && (chk_sc_rows[48+slot*6+:6] == -6'sd32)))) begin
        chk_sc_saturate = 1'b1;
      end
    end
  end

  cp_sc_ctr_saturate :
  cover property (trn_commit_valid && chk_sc_saturate);

  cp_sc_theta_move :
  cover property (trn_sc_theta_we && (trn_sc_theta != sc_theta));

  ap_loop_slots :
  assert property (trn_loop_valid == (trn_loop_slot_valid != 4'b0000))
  else $error("loop valid does not match its slots");

  // The blocks of a pair sit in different halves, so two row writes of one
  // commit never meet in one RAM
  ap_write_halves :
  assert property (((&trn_bfn_bst_we) |-> trn_bfn_bst_wrow[0] != trn_bfn_bst_wrow[8])
                   and ((&trn_bfn_w2d_we) |-> trn_bfn_w2d_wrow[0] != trn_bfn_w2d_wrow[8]))
  else $error("two row writes of one commit in one half");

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
      (trn_bfn_rd1_valid |-> !$isunknown({trn_bfn_w2d_row, trn_bfn_w1d_word})))
  else $error("read row unknown");

  // --------------------------------------------------------------------------
  // BTB and indirect write handshakes
  // --------------------------------------------------------------------------

  ap_btb_hold :
  assert property (trn_btb_valid && !btb_wr_ready |=> trn_btb_valid && $stable(
      {trn_btb_set, trn_btb_way, trn_btb_alloc, trn_btb_entry, trn_btb_pc, trn_btb_s1_new,
       trn_btb_s1_target}
  ))
  else $error("BTB write withdrawn or changed before it was taken");

  ap_ind_hold :
  assert property (trn_ind_valid && !ind_wr_ready |=> trn_ind_valid && $stable(
      {trn_ind_idx, trn_ind_entry}
  ))
  else $error("indirect write withdrawn or changed before it was taken");

  ap_a_copy :
  assert property (trn_a_copy == trn_a_idx)
  else $error("copy of the oldest job's index %0d differs from %0d", trn_a_copy, trn_a_idx);

  ap_a_hot :
  assert property (trn_a_hot == (16'd1 << trn_a_idx))
  else $error("one-hot copy %h of the oldest job's index differs from %0d", trn_a_hot, trn_a_idx);

  ap_a_loop :
  assert property (trn_pend_cnt != 0 |-> trn_a_loop == akb_loop_fields(trn_a_wjob))
  else $error("loop register of the oldest job differs from job %0d", trn_a_idx);

  ap_post_leave :
  assert property (trn_post_leave |-> trn_post_valid)
  else $error("post queue popped while empty");

  // Lane 0's write goes first on each port, so a job that still holds both
  // writes of a port shows lane 0's
  ap_btb_lane_order :
  assert property (trn_post_valid && trn_post_btb_pend == 2'b11 && btb_wr_ready
                   |=> trn_post_btb_pend == 2'b10)
  else $error("BTB writes of a job out of lane order");

  ap_ind_lane_order :
  assert property (trn_post_valid && trn_post_ind_pend == 2'b11 && ind_wr_ready
                   |=> trn_post_ind_pend == 2'b10)
  else $error("indirect writes of a job out of lane order");

  // --------------------------------------------------------------------------
  // Retire intake and held parts
  // --------------------------------------------------------------------------

  logic [1:0] chk_role0;
  logic       chk_own_bdisc;
  logic       chk_first_alone;
  logic       chk_second;
  logic       chk_pair;
  logic       chk_alone;
  logic       chk_hold;
  assign chk_role0       = ftq_rt_role[1:0];
  assign chk_own_bdisc   = ftq_bdisc_rd[ftq_rt_hart];
  assign chk_first_alone = trn_take_rt && chk_role0 == AKB_ROLE_FIRST && !ftq_rt_valid[1];
  assign chk_second      = trn_take_rt && chk_role0 == AKB_ROLE_SECOND;
  assign chk_pair        = trn_take_rt && chk_role0 == AKB_ROLE_FIRST && ftq_rt_valid[1];
  assign chk_hold        = chk_first_alone && !chk_own_bdisc;
  assign chk_alone       = trn_take_rt && (chk_role0 == AKB_ROLE_ALONE
                                           || (chk_first_alone && chk_own_bdisc));

  // Ghost copy of the FTQ index of each held FIRST
  logic [5:0] chk_held_idx_q[2];

  always_ff @(posedge clk) begin
    if (chk_hold) begin
      chk_held_idx_q[ftq_rt_hart] <= ftq_rt_idx[5:0];
    end
  end

  // The entry after first in the range of the hart: one hart holds the whole
  // FTQ, two harts a half each
  localparam int HALF = FTQ_DEPTH / 2;

  function automatic logic chk_is_next(input logic two_hart, input logic hart,
                                       input logic [5:0] first, input logic [5:0] idx);
    logic [5:0] base;
    logic [5:0] last;
    base = (two_hart && hart) ? 6'(HALF) : 6'd0;
    last = (two_hart && !hart) ? 6'(HALF - 1) : 6'(FTQ_DEPTH - 1);
    return idx == ((first == last) ? base : first + 6'd1);
  endfunction

  ap_lane1_role :
  assert property (ftq_rt_valid[1] |-> ftq_rt_valid[0] && chk_role0 == AKB_ROLE_FIRST
                   && ftq_rt_role[3:2] == AKB_ROLE_SECOND)
  else $error("lane 1 retire without its FIRST on lane 0");

  ap_lane1_next :
  assert property (ftq_rt_valid[1] |-> chk_is_next(ctl_two_hart, ftq_rt_hart, ftq_rt_idx[5:0],
                                                   ftq_rt_idx[11:6]))
  else $error("pair retired at %0d and %0d", ftq_rt_idx[5:0], ftq_rt_idx[11:6]);

  // A hart that holds a part retires its SECOND next, unless a flush-all
  // discards it. A part whose SECOND was discarded creates its job in that
  // cycle, before a FIRST of the same hart retires alone.
  ap_held_once :
  assert property (chk_first_alone |-> !trn_held[ftq_rt_hart]
                   || (trn_orphan_form && trn_orphan_hart == ftq_rt_hart))
  else $error("FIRST retired alone while its hart holds a part");

  ap_held_passed :
  assert property (trn_take_rt && !chk_second |-> !trn_held[ftq_rt_hart] || trn_waiting[ftq_rt_hart])
  else $error("retire of hart %0d passed the part it holds", ftq_rt_hart);

  ap_second_held :
  assert property (chk_second |-> trn_held[ftq_rt_hart] && !trn_orphan[ftq_rt_hart])
  else $error("SECOND retired without the part of its FIRST");

  ap_orphan_held :
  assert property ((trn_orphan & ~trn_held) == 2'b00)
  else $error("discarded SECOND marked without a held part");

  logic [5:0] chk_first_idx;
  assign chk_first_idx = chk_held_idx_q[ftq_rt_hart];

  ap_second_next :
  assert property (chk_second && trn_held[ftq_rt_hart]
                   |-> chk_is_next(ctl_two_hart, ftq_rt_hart, chk_first_idx, ftq_rt_idx[5:0]))
  else $error("SECOND retired at %0d after its FIRST at %0d", ftq_rt_idx[5:0], chk_first_idx);

  ap_bdisc_second :
  assert property (chk_second |-> !ftq_bdisc_rd[ftq_rt_hart])
  else $error("SECOND retired and discarded in one cycle");

  // A part whose SECOND is discarded creates its job in that cycle, hart 0
  // first, and hart 1's waits one cycle when both are discarded together
  ap_orphan_now :
  assert property (!ctl_sweep && (|trn_waiting) |-> trn_orphan_form
                   && trn_orphan_hart == !trn_waiting[0])
  else $error("part of a discarded SECOND formed no job");

  ap_orphan_alone :
  assert property (!ctl_sweep && (|trn_waiting) |=> trn_valid_b1 && trn_lanes_b1 == 2'b01)
  else $error("part of a discarded SECOND formed a job of two lanes");

  ap_orphan_late :
  assert property ((|trn_orphan) |-> trn_orphan == 2'b10 && $past(trn_waiting == 2'b11))
  else $error("part of a discarded SECOND waited more than one cycle");

  // The skid register is empty whenever a part creates its job, so a retire
  // that waits there creates its job in the next cycle, and none is lost
  ap_skid_once :
  assert property (trn_skid_valid |-> !trn_orphan_form || ctl_sweep)
  else $error("retire waited more than one cycle in the skid register");

  ap_skid_room :
  assert property (!(trn_skid_valid && trn_orphan_form && trn_form_rt))
  else $error("retire lost at a full skid register");

  ap_skid_load :
  assert property (trn_skid_load == (trn_form_rt && (trn_orphan_form || trn_skid_valid)))
  else $error("skid register loaded by the wrong retire");

  ap_held_leaves :
  assert property (ctl_sweep |=> trn_held == 2'b00 && !trn_skid_valid)
  else $error("part or skid register held through the sweep");

  ap_lanes_b1 :
  assert property ((!trn_lanes_b1[1] || trn_lanes_b1[0]) && (trn_valid_b1 == trn_lanes_b1[0]))
  else $error("B lane captured without A");

  ap_empty_held :
  assert property (trn_empty |-> trn_held == 2'b00 && !trn_skid_valid)
  else $error("trn_empty high with a part held or a retire waiting");

  // --------------------------------------------------------------------------
  // Jobs of each hart in retire order
  // --------------------------------------------------------------------------
  // A ghost queue per hart holds the jobs that its retires and discards make,
  // in the order of the FIRST or ALONE block of each: the block PCs, whether
  // the job holds a pair, and the cycle from which it can be created. A pair
  // is a FIRST and the SECOND at the entry after it, retired together or the
  // SECOND later with no discard and no other retire of the hart between.
  // Each job the builder captures must be its hart's oldest, with the same
  // lanes and PCs, created at most one cycle after it became ready.
  localparam int GQ = 4;

  typedef struct packed {
    logic        two;
    logic        ready;
    logic [46:0] pc_a;
    logic [46:0] pc_b;
    logic [31:0] since;
  } chk_job_t;

  chk_job_t   chk_q[2][GQ];
  logic [2:0] chk_cnt_q[2];
  logic [31:0] chk_cycle_q;

  logic [46:0] chk_pc0;
  logic [46:0] chk_pc1;
  assign chk_pc0 = ftq_rt_entry[AKB_CE_PC_LSB+:47];
  assign chk_pc1 = ftq_rt_entry[AKB_CE_W+AKB_CE_PC_LSB+:47];

  chk_job_t   chk_head_b1;
  logic       chk_cap;
  assign chk_head_b1 = chk_q[trn_hart_b1][0];
  assign chk_cap     = trn_valid_b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_cycle_q <= '0;
      chk_cnt_q[0] <= '0;
      chk_cnt_q[1] <= '0;
    end else begin
      chk_cycle_q <= chk_cycle_q + 32'd1;
      for (int h = 0; h < 2; h++) begin
        automatic logic [2:0] cnt = chk_cnt_q[h];
        automatic chk_job_t q[GQ] = chk_q[h];

        // Job captured by the builder
        if (chk_cap && trn_hart_b1 == 1'(h) && cnt != 3'd0) begin
          for (int e = 0; e < GQ - 1; e++) q[e] = q[e+1];
          cnt = cnt - 3'd1;
        end

        if (ctl_sweep) begin
          cnt = '0;
        end else begin
          // A discard readies the held part as a job of A alone
          if (ftq_bdisc_rd[h] && cnt != 3'd0 && !q[2'(cnt-3'd1)].ready) begin
            q[2'(cnt-3'd1)].ready = 1'b1;
            q[2'(cnt-3'd1)].since = chk_cycle_q;
          end
          if (ftq_rt_hart == 1'(h)) begin
            if (chk_second && cnt != 3'd0 && !q[2'(cnt-3'd1)].ready) begin
              q[2'(cnt-3'd1)].two   = 1'b1;
              q[2'(cnt-3'd1)].ready = 1'b1;
              q[2'(cnt-3'd1)].pc_b  = chk_pc0;
              q[2'(cnt-3'd1)].since = chk_cycle_q;
            end else if ((chk_alone || chk_pair || chk_hold) && cnt != 3'(GQ)) begin
              q[2'(cnt)] = '{two: chk_pair, ready: !chk_hold, pc_a: chk_pc0, pc_b: chk_pc1,
                         since: chk_cycle_q};
              cnt = cnt + 3'd1;
            end
          end
        end
        chk_q[h] <= q;
        chk_cnt_q[h] <= cnt;
      end
    end
  end

  ap_job_room :
  assert property (chk_cnt_q[0] < 3'(GQ) && chk_cnt_q[1] < 3'(GQ))
  else $error("more than %0d jobs of a hart wait to be created", GQ - 1);

  ap_job_expected :
  assert property (chk_cap |-> chk_cnt_q[trn_hart_b1] != 3'd0 && chk_head_b1.ready)
  else $error("job of hart %0d created from no retire or discard", trn_hart_b1);

  ap_job_order :
  assert property (chk_cap && chk_cnt_q[trn_hart_b1] != 3'd0 |->
      trn_lane0_b1[AKB_TR_PC_LSB+:47] == chk_head_b1.pc_a)
  else $error("job of hart %0d created out of retire order", trn_hart_b1);

  // No job joins entries of two different pairs
  ap_job_pair :
  assert property (chk_cap && chk_cnt_q[trn_hart_b1] != 3'd0 |->
      trn_lanes_b1[1] == chk_head_b1.two
      && (!trn_lanes_b1[1] || trn_lane1_b1[AKB_TR_PC_LSB+:47] == chk_head_b1.pc_b))
  else $error("job of hart %0d does not hold one committed pair", trn_hart_b1);

  // A job is created in the cycle in which it becomes ready or the next one,
  // and captured one cycle after its creation
  ap_job_bound :
  assert property (chk_cap && chk_cnt_q[trn_hart_b1] != 3'd0 |->
      chk_cycle_q - chk_head_b1.since inside {32'd1, 32'd2})
  else $error("job of hart %0d created %0d cycles after it became ready", trn_hart_b1,
              chk_cycle_q - chk_head_b1.since - 32'd1);

  for (genvar h = 0; h < 2; h++) begin : g_job_late
    ap_job_late :
    assert property (!(chk_cnt_q[h] != 3'd0 && chk_q[h][0].ready
                       && chk_cycle_q - chk_q[h][0].since > 32'd2))
    else $error("ready job of hart %0d never created", h);
  end

  // Every job leaves the pending queue in creation order, once
  logic [31:0] chk_serial_q;
  logic [31:0] chk_entry_serial_q[16];
  logic [31:0] chk_last_commit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_serial_q      <= 32'd1;
      chk_last_commit_q <= '0;
    end else begin
      if (trn_push) begin
        chk_entry_serial_q[trn_new_idx] <= chk_serial_q;
        chk_serial_q <= chk_serial_q + 32'd1;
      end
      if (trn_commit_valid) chk_last_commit_q <= chk_entry_serial_q[trn_a_idx];
    end
  end

  ap_commit_order :
  assert property (trn_commit_valid |-> chk_entry_serial_q[trn_a_idx] > chk_last_commit_q)
  else $error("job committed out of creation order or twice");

  // --------------------------------------------------------------------------
  // Sweep
  // --------------------------------------------------------------------------

  ap_sweep :
  assert property (trn_valid_b1 |-> !$past(ctl_sweep) && ($past(ftq_rt_valid[0])
                                                         || $past(|ftq_bdisc_rd)
                                                         || $past(|trn_orphan)
                                                         || $past(trn_skid_valid)))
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
  cover property (trn_bfn_w2d_we != 2'b00 && trn_bfn_bst_we == 2'b00);

  cp_loop_only :
  cover property (trn_loop_valid && trn_bfn_bst_we == 2'b00 && trn_bfn_w2d_we == 2'b00);

  cp_pair_job :
  cover property (trn_valid_b1 && trn_lanes_b1 == 2'b11);

  cp_split_pair :
  cover property (chk_second && trn_held[ftq_rt_hart]);

  cp_orphan :
  cover property ((|(ftq_bdisc_rd & trn_held)) && !trn_form_rt);

  cp_orphan_beside_retire :
  cover property ((|(ftq_bdisc_rd & trn_held)) && trn_form_rt);

  cp_orphan_both :
  cover property (trn_waiting == 2'b11);

  cp_skid_second :
  cover property (trn_skid_load && chk_second);

  cp_skid_chain :
  cover property (trn_skid_load && trn_skid_valid);

  cp_shared_row :
  cover property (trn_bfn_w1d_we[0] && $countones(trn_bfn_w1d_wmask[3:0]) == 1
                  && trn_bfn_w2d_we == 2'b11);

  cp_write_wait :
  cover property (chk_btb_wait_q >= 4'd8 || chk_ind_wait_q >= 4'd8);

endmodule
