// =============================================================================
// akb_pipe_chk.sv
// Bound checker for the prediction pipeline control
// =============================================================================

module akb_pipe_chk #(
    parameter int FTQ_DEPTH = 48
) (
    input logic         clk,
    input logic         rst_n,
    input logic         ctl_two_hart,
    input logic         ctl_sweep,
    input logic         ctl_drain,
    input logic         ctl_hart_hold,
    input logic [ 11:0] ftq_free,
    input logic [ 11:0] ftq_tail_idx,
    input logic [  1:0] ftq_rd_valid_rd,
    input logic [ 93:0] ftq_rd_next_pc_rd,
    input logic [  1:0] hist_repairing,
    input logic         trn_level_high,
    input logic         pipe_valid_p0,
    input logic         pipe_hart_p0,
    input logic [ 46:0] pipe_pc_p0,
    input logic         pipe_blank_p0,
    input logic         pipe_valid_p1,
    input logic         pipe_hart_p1,
    input logic [ 46:0] pipe_pc_p1,
    input logic         pipe_blank_p1,
    input logic         pipe_valid_p2,
    input logic         pipe_hart_p2,
    input logic         pipe_blank_p2,
    input logic         pipe_valid_p3,
    input logic         pipe_hart_p3,
    input logic         pipe_blank_p3,
    input logic [  1:0] pipe_slot_valid_p1,
    input logic [  1:0] pipe_reach_p1,
    input logic [  1:0] pipe_taken_p1,
    input logic         pipe_p1_override,
    input logic         pipe_p3_override,
    input logic [335:0] pipe_blk_p3,
    input logic         pipe_cmt_valid,
    input logic         pipe_cmt_hart,
    input logic [  5:0] pipe_cmt_idx,
    input logic [335:0] pipe_cmt_entry,
    input logic         pipe_nonblank_busy,
    input logic [ 15:0] pipe_events,
    input logic [  1:0] pipe_pc_valid_p0,
    input logic [  1:0] pipe_first_p0,
    input logic [  1:0] pipe_eligible_p0,
    input logic         pipe_train_take_p0,
    input logic [  1:0] pipe_park_valid,
    input logic [  1:0] pipe_park_ready,
    input logic [  1:0] pipe_park_load,
    input logic [  1:0] pipe_park_commit,
    input logic         pipe_p3_commit
);

  // The shared definitions hold far more than this checker uses.
  // verilator lint_off UNUSEDPARAM
  `include "akb_defs.vh"
  // verilator lint_on UNUSEDPARAM

  default clocking chk_cb @(posedge clk);
  endclocking

  // The reset is asynchronous in the design and sampled here only to
  // disable the assertions.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // --------------------------------------------------------------------------
  // Shadow state
  // --------------------------------------------------------------------------
  logic        chk_last_q;
  logic        chk_older_q;
  logic [ 1:0] chk_restart;
  logic        chk_first_p1_q;
  logic        chk_first_p2_q;
  logic        chk_first_p3_q;
  logic [46:0] chk_restart_pc_q[2];
  logic [ 1:0] chk_inflight    [2];
  logic [ 5:0] chk_free        [2];
  logic [ 5:0] chk_tail        [2];
  logic [ 1:0] chk_stage_busy;
  logic [15:0] chk_event_mask;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      chk_inflight[h] = 2'(pipe_valid_p1 && (pipe_hart_p1 == 1'(h)))
                      + 2'(pipe_valid_p2 && (pipe_hart_p2 == 1'(h)))
                      + 2'(pipe_valid_p3 && (pipe_hart_p3 == 1'(h)));
      chk_stage_busy[h] = chk_inflight[h] != 2'd0;
      chk_free[h] = ftq_free[h*6+:6];
      chk_tail[h] = ftq_tail_idx[h*6+:6];
    end
  end

  // Hart of the older restart, the one whose redirect was taken first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_older_q <= 1'b0;
    end else if (ftq_rd_valid_rd == 2'b11) begin
      chk_older_q <= !chk_last_q;
    end else if (ftq_rd_valid_rd != 2'b00) begin
      chk_older_q <= !ftq_rd_valid_rd[1];
    end
  end

  assign chk_restart = pipe_eligible_p0 & pipe_first_p0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_last_q     <= 1'b1;
      chk_first_p1_q <= 1'b0;
      chk_first_p2_q <= 1'b0;
      chk_first_p3_q <= 1'b0;
    end else begin
      if (pipe_valid_p0) begin
        chk_last_q <= pipe_hart_p0;
      end
      chk_first_p1_q <= pipe_valid_p0 && pipe_first_p0[pipe_hart_p0];
      chk_first_p2_q <= chk_first_p1_q;
      chk_first_p3_q <= chk_first_p2_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < 2; h++) begin
      if (ftq_rd_valid_rd[h]) begin
        chk_restart_pc_q[h] <= ftq_rd_next_pc_rd[h*47+:47];
      end
    end
  end

  always_comb begin
    chk_event_mask = '0;
    chk_event_mask[AKB_EV_P1_OVERRIDE] = 1'b1;
    chk_event_mask[AKB_EV_P3_OVERRIDE] = 1'b1;
    chk_event_mask[AKB_EV_TRAIN_SLOT] = 1'b1;
    chk_event_mask[AKB_EV_BLANK] = 1'b1;
    chk_event_mask[AKB_EV_L0_HIT] = 1'b1;
    chk_event_mask[AKB_EV_LOOP_OVERRIDE] = 1'b1;
    chk_event_mask[AKB_EV_IND_HIT] = 1'b1;
  end

  // --------------------------------------------------------------------------
  // Known control
  // --------------------------------------------------------------------------
  ap_control_known :
  assert property (!$isunknown(
      {pipe_valid_p0, pipe_valid_p1, pipe_valid_p2, pipe_valid_p3, pipe_cmt_valid, pipe_park_valid}
  ))
  else $error("pipeline valid bits unknown");

  ap_p0_known :
  assert property (pipe_valid_p0 |-> !$isunknown({pipe_hart_p0, pipe_pc_p0, pipe_blank_p0}))
  else $error("P0 block fields unknown");

  ap_override_known :
  assert property (!$isunknown({pipe_p1_override, pipe_p3_override}))
  else $error("override unknown");

  ap_commit_known :
  assert property (pipe_cmt_valid |-> !$isunknown({pipe_cmt_hart, pipe_cmt_idx}))
  else $error("commit hart or index unknown");

  // --------------------------------------------------------------------------
  // P0 issue
  // --------------------------------------------------------------------------
  ap_issue_pc_valid :
  assert property (pipe_valid_p0 |-> pipe_pc_valid_p0[pipe_hart_p0])
  else $error("P0 issue for hart %0d without a valid PC", pipe_hart_p0);

  ap_issue_not_repairing :
  assert property (pipe_valid_p0 |-> !ftq_rd_valid_rd[pipe_hart_p0] && !hist_repairing[pipe_hart_p0])
  else $error("P0 issue for hart %0d during its redirect or repair", pipe_hart_p0);

  ap_issue_not_parked :
  assert property (pipe_valid_p0 |-> !pipe_park_valid[pipe_hart_p0])
  else $error("P0 issue for hart %0d with its park register full", pipe_hart_p0);

  ap_issue_not_held :
  assert property (pipe_valid_p0 |-> !ctl_hart_hold)
  else $error("P0 issue during the hart-mode hold");

  ap_issue_one_hart :
  assert property (pipe_valid_p0 && !ctl_two_hart |-> pipe_hart_p0 == 1'b0)
  else $error("P0 issue for hart 1 in one-hart mode");

  ap_issue_credit :
  assert property (pipe_valid_p0 && !pipe_first_p0[pipe_hart_p0]
                   |-> chk_free[pipe_hart_p0] > 6'(chk_inflight[pipe_hart_p0]) + 6'd1)
  else $error("P0 issue for hart %0d without a credit", pipe_hart_p0);

  ap_issue_blank :
  assert property (pipe_valid_p0 |-> pipe_blank_p0 == (ctl_sweep || ctl_drain))
  else $error("P0 blank bit disagrees with sweep and drain");

  ap_issue_eligible :
  assert property (pipe_valid_p0 |-> pipe_eligible_p0[pipe_hart_p0])
  else $error("P0 issue for an ineligible hart");

  ap_issue_any_eligible :
  assert property ((pipe_eligible_p0 != 2'b00) |-> pipe_valid_p0)
  else $error("eligible hart not issued");

  ap_round_robin :
  assert property ((pipe_eligible_p0 == 2'b11) && (chk_restart == 2'b00) |->
                   pipe_hart_p0 != chk_last_q)
  else $error("round robin picked hart %0d twice", pipe_hart_p0);

  ap_restart_first :
  assert property ((chk_restart == 2'b01) || (chk_restart == 2'b10) |->
                   pipe_hart_p0 == chk_restart[1])
  else $error("sequential block of hart %0d issued ahead of a restart", pipe_hart_p0);

  ap_restart_older :
  assert property ((chk_restart == 2'b11) |-> pipe_hart_p0 == chk_older_q)
  else $error("younger restart of hart %0d issued ahead of the older one", pipe_hart_p0);

  cp_two_restarts :
  cover property (chk_restart == 2'b11);

  ap_restart_pc :
  assert property (pipe_valid_p0 && pipe_first_p0[pipe_hart_p0]
                   |-> pipe_pc_p0 == chk_restart_pc_q[pipe_hart_p0])
  else $error("first block after a redirect does not start at the redirect target");

  // --------------------------------------------------------------------------
  // Training slot
  // --------------------------------------------------------------------------
  ap_train_slot_level :
  assert property (pipe_train_take_p0 |-> trn_level_high)
  else $error("training slot taken while the update buffer is below its level");

  ap_train_slot_idle :
  assert property (pipe_train_take_p0 |-> !pipe_valid_p0)
  else $error("P0 issue in a training slot");

  ap_train_slot_spacing :
  assert property (pipe_train_take_p0 |=> !pipe_train_take_p0 [* 3])
  else $error("training slots closer than four cycles");

  // --------------------------------------------------------------------------
  // Stages
  // --------------------------------------------------------------------------
  ap_p1_from_p0 :
  assert property (pipe_valid_p1 |-> $past(pipe_valid_p0) && ($past(pipe_hart_p0) == pipe_hart_p1))
  else $error("P1 block without a P0 issue");

  ap_p1_pc :
  assert property (pipe_valid_p1 |-> pipe_pc_p1 == $past(pipe_pc_p0))
  else $error("P1 block PC differs from its P0 issue");

  ap_p2_from_p1 :
  assert property (pipe_valid_p2 |-> $past(pipe_valid_p1) && ($past(pipe_hart_p1) == pipe_hart_p2))
  else $error("P2 block without a P1 block");

  ap_p3_from_p2 :
  assert property (pipe_valid_p3 |-> $past(pipe_valid_p2) && ($past(pipe_hart_p2) == pipe_hart_p3))
  else $error("P3 block without a P2 block");

  ap_p1_override_valid :
  assert property (pipe_p1_override |-> pipe_valid_p1 && !pipe_blank_p1)
  else $error("P1 override without a non-blank P1 block");

  ap_p3_override_valid :
  assert property (pipe_p3_override |-> pipe_valid_p3 && !pipe_blank_p3)
  else $error("P3 override without a non-blank P3 block");

  ap_blank_no_slots :
  assert property (pipe_valid_p1 && pipe_blank_p1
                   |-> (pipe_slot_valid_p1 == 2'b00) && (pipe_reach_p1 == 2'b00)
                       && (pipe_taken_p1 == 2'b00))
  else $error("blank P1 block carries slots");

  ap_reach_valid :
  assert property (pipe_valid_p1 |-> (pipe_reach_p1 & ~pipe_slot_valid_p1) == 2'b00)
  else $error("P1 reaches a slot that is not usable");

  ap_taken_reach :
  assert property (pipe_valid_p1 |-> (pipe_taken_p1 & ~pipe_reach_p1) == 2'b00)
  else $error("P1 takes a slot that is not reached");

  ap_taken_first :
  assert property (pipe_valid_p1 && pipe_taken_p1[0] |-> !pipe_reach_p1[1])
  else $error("P1 reaches slot 1 behind a taken slot 0");

  // --------------------------------------------------------------------------
  // Kills
  // --------------------------------------------------------------------------
  for (genvar h = 0; h < 2; h++) begin : g_kill
    ap_repair_kill :
    assert property (ftq_rd_valid_rd[h] |=> !chk_stage_busy[h] && !pipe_park_valid[h])
    else $error("hart %0d block survives a redirect", h);

    ap_p3_override_kill :
    assert property (pipe_p3_override && (pipe_hart_p3 == h) |=> !chk_stage_busy[h])
    else $error("hart %0d block survives a P3 override", h);

    ap_p1_override_kill :
    assert property (pipe_p1_override && (pipe_hart_p1 == h)
                     |=> !(pipe_valid_p1 && (pipe_hart_p1 == 1'(h))))
    else $error("hart %0d P0 block survives a P1 override", h);
  end

  // --------------------------------------------------------------------------
  // Commit bus and park registers
  // --------------------------------------------------------------------------
  ap_commit_free :
  assert property (pipe_cmt_valid |-> chk_free[pipe_cmt_hart] != 6'd0)
  else $error("commit for hart %0d without a free entry", pipe_cmt_hart);

  ap_commit_tail :
  assert property (pipe_cmt_valid |-> pipe_cmt_idx == chk_tail[pipe_cmt_hart])
  else $error("commit index is not the tail of hart %0d", pipe_cmt_hart);

  ap_commit_one_source :
  assert property ($onehot0({pipe_p3_commit, pipe_park_commit}))
  else $error("two commit sources in one cycle");

  ap_commit_p3 :
  assert property (pipe_p3_commit
                   |-> pipe_valid_p3 && !ftq_rd_valid_rd[pipe_hart_p3]
                       && (pipe_cmt_hart == pipe_hart_p3) && (pipe_cmt_entry == pipe_blk_p3))
  else $error("P3 commit does not carry the surviving P3 block");

  ap_commit_blank :
  assert property (pipe_cmt_valid && pipe_cmt_entry[AKB_CE_BLANK_BIT]
                   |-> !pipe_cmt_entry[AKB_CE_SLOT_LSB+AKB_CS_VALID_BIT]
                       && !pipe_cmt_entry[AKB_CE_SLOT_LSB+AKB_CS_W+AKB_CS_VALID_BIT]
                       && (pipe_cmt_entry[AKB_CE_END_LSB+:4] == 4'hf)
                       && !pipe_cmt_entry[AKB_CE_CROSS_BIT])
  else $error("blank commit carries slots or a short end");

  ap_free_range :
  assert property ((32'(chk_free[0]) <= FTQ_DEPTH) && (32'(chk_free[1]) <= FTQ_DEPTH))
  else $error("ftq_free above the FTQ depth");

  for (genvar h = 0; h < 2; h++) begin : g_park
    ap_park_first :
    assert property (pipe_park_load[h] |-> chk_first_p3_q)
    else $error("hart %0d parks a block that is not the first after a redirect", h);

    ap_park_load_empty :
    assert property (pipe_park_load[h] |-> !pipe_park_valid[h])
    else $error("hart %0d park register loaded while full", h);

    ap_park_alone :
    assert property (pipe_park_valid[h] |-> !chk_stage_busy[h])
    else $error("hart %0d has blocks in flight behind its park register", h);

    ap_park_commit_free :
    assert property (pipe_park_commit[h] |-> pipe_park_valid[h] && (chk_free[h] != 6'd0))
    else $error("hart %0d park register commits without a free entry", h);

    ap_park_progress :
    assert property (pipe_park_ready[h] |-> ##[1:4] !pipe_park_valid[h])
    else $error("hart %0d park register waits past four cycles with a free entry", h);

    cp_park_load :
    cover property (pipe_park_load[h]);

    cp_park_commit :
    cover property (pipe_park_commit[h]);

    cp_park_wait :
    cover property (pipe_park_ready[h] && pipe_p3_commit);
  end

  // --------------------------------------------------------------------------
  // Drain status and events
  // --------------------------------------------------------------------------
  ap_busy :
  assert property ((pipe_valid_p1 && !pipe_blank_p1) || (pipe_valid_p2 && !pipe_blank_p2)
                   || (pipe_valid_p3 && !pipe_blank_p3) |-> pipe_nonblank_busy)
  else $error("non-blank block in flight without pipe_nonblank_busy");

  ap_events_unused :
  assert property ((pipe_events & ~chk_event_mask) == 16'd0)
  else $error("pipe_events drives a bit it does not own");

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  cp_both_eligible :
  cover property (pipe_eligible_p0 == 2'b11);

  cp_train_lost :
  cover property (pipe_train_take_p0 && (pipe_eligible_p0 == 2'b00) && pipe_events[AKB_EV_TRAIN_SLOT]);

  cp_first_no_free :
  cover property (pipe_valid_p0 && pipe_first_p0[pipe_hart_p0] && (chk_free[pipe_hart_p0] == 6'd0));

  cp_p1_override :
  cover property (pipe_p1_override);

  cp_p3_override :
  cover property (pipe_p3_override);

  cp_p1_and_p3_override :
  cover property (pipe_p1_override && pipe_p3_override && (pipe_hart_p1 == pipe_hart_p3));

  cp_blank_commit :
  cover property (pipe_cmt_valid && pipe_cmt_entry[AKB_CE_BLANK_BIT]);

  cp_redirect_both :
  cover property (ftq_rd_valid_rd == 2'b11);

endmodule
