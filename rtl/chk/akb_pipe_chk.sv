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
    input logic [  1:0] ftq_rd_exe_rd,
    input logic [  1:0] hist_repairing,
    input logic         trn_level_high,
    input logic [ 46:0] ras_top_p1,
    input logic [ 46:0] ras_next_p1,
    input logic [  1:0] l0_hit_p0,
    input logic [ 93:0] l0_next_pc_p0,
    input logic [  1:0] l0_an_valid_p0,
    input logic [ 93:0] l0_an_pc_p0,
    input logic [ 46:0] pipe_next_pc_p1,
    input logic [ 46:0] pipe_next_pc_p3,
    input logic [  1:0] pipe_valid_p0,
    input logic         pipe_hart_p0,
    input logic [ 93:0] pipe_pc_p0,
    input logic         pipe_blank_p0,
    input logic [  1:0] pipe_valid_p1,
    input logic         pipe_hart_p1,
    input logic [ 93:0] pipe_pc_p1,
    input logic         pipe_blank_p1,
    input logic [  1:0] pipe_valid_p2,
    input logic         pipe_hart_p2,
    input logic         pipe_blank_p2,
    input logic [  1:0] pipe_valid_p3,
    input logic         pipe_hart_p3,
    input logic         pipe_blank_p3,
    input logic [  3:0] pipe_slot_valid_p1,
    input logic [  3:0] pipe_reach_p1,
    input logic [  3:0] pipe_taken_p1,
    input logic [ 93:0] pipe_lane_next_p1,
    input logic         pipe_p1_override,
    input logic         pipe_p1_disc_b,
    input logic [  1:0] pipe_fail_p3,
    input logic         pipe_p3_override,
    input logic [683:0] pipe_blk_p3,
    input logic [  1:0] pipe_cmt_valid,
    input logic         pipe_cmt_hart,
    input logic [ 11:0] pipe_cmt_idx,
    input logic [  3:0] pipe_cmt_role,
    input logic [683:0] pipe_cmt_entry,
    input logic [187:0] pipe_cmt_target,
    input logic         pipe_nonblank_busy,
    input logic [ 25:0] pipe_events,
    input logic [  1:0] pipe_pc_valid_p0,
    input logic [  1:0] pipe_first_p0,
    input logic [  1:0] pipe_eligible_p0,
    input logic [  1:0] pipe_credit2_p0,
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

  localparam int CE_W = AKB_CE_W;
  localparam int HALF = FTQ_DEPTH / 2;

  // --------------------------------------------------------------------------
  // Shadow state
  // --------------------------------------------------------------------------
  logic        chk_last_q;
  logic        chk_older_q;
  logic [ 1:0] chk_restart;
  logic        chk_first_p1_q;
  logic        chk_first_p2_q;
  logic        chk_first_p3_q;
  logic [46:0] chk_restart_pc_q  [2];
  logic [ 2:0] chk_inflight      [2];
  logic [ 5:0] chk_free          [2];
  logic [ 5:0] chk_tail          [2];
  logic [ 1:0] chk_stage_busy;
  logic [25:0] chk_event_mask;
  logic [ 5:0] chk_idx1;
  logic [ 5:0] chk_last_idx;
  logic [46:0] chk_ras_top_p2_q;
  logic [46:0] chk_ras_top_p3_q;
  logic [46:0] chk_ras_next_p2_q;
  logic [46:0] chk_ras_next_p3_q;

  function automatic logic [2:0] chk_lanes(input logic [1:0] valid);
    return 3'(valid[0]) + 3'(valid[1]);
  endfunction

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      chk_inflight[h] = ((pipe_hart_p1 == 1'(h)) ? chk_lanes(pipe_valid_p1) : 3'd0) +
          ((pipe_hart_p2 == 1'(h)) ? chk_lanes(pipe_valid_p2) : 3'd0) +
          ((pipe_hart_p3 == 1'(h)) ? chk_lanes(pipe_valid_p3) : 3'd0);
      chk_stage_busy[h] = chk_inflight[h] != 3'd0;
      chk_free[h] = ftq_free[h*6+:6];
      chk_tail[h] = ftq_tail_idx[h*6+:6];
    end
  end

  // Hart of the older restart. Of two redirects accepted together the
  // execute one is older, else hart 0.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_older_q <= 1'b0;
    end else if (ftq_rd_valid_rd == 2'b11) begin
      chk_older_q <= (ftq_rd_exe_rd == 2'b10);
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
      if (pipe_valid_p0[0]) begin
        chk_last_q <= pipe_hart_p0;
      end
      chk_first_p1_q <= pipe_valid_p0[0] && pipe_first_p0[pipe_hart_p0];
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
    chk_ras_top_p2_q  <= ras_top_p1;
    chk_ras_top_p3_q  <= chk_ras_top_p2_q;
    chk_ras_next_p2_q <= ras_next_p1;
    chk_ras_next_p3_q <= chk_ras_next_p2_q;
  end

  // Lane 1 commit index, wrapping within the hart's half
  assign chk_last_idx = (pipe_cmt_hart || !ctl_two_hart) ? 6'(FTQ_DEPTH - 1) : 6'(HALF - 1);
  assign chk_idx1 = (pipe_cmt_idx[5:0] == chk_last_idx) ? (pipe_cmt_hart ? 6'(HALF) : 6'd0)
                                                         : pipe_cmt_idx[5:0] + 6'd1;

  always_comb begin
    chk_event_mask = '0;
    chk_event_mask[AKB_EV_P1_OVERRIDE] = 1'b1;
    chk_event_mask[AKB_EV_P3_OVERRIDE] = 1'b1;
    chk_event_mask[AKB_EV_TRAIN_SLOT] = 1'b1;
    chk_event_mask[AKB_EV_BLANK] = 1'b1;
    chk_event_mask[AKB_EV_L0_HIT] = 1'b1;
    chk_event_mask[AKB_EV_LOOP_OVERRIDE] = 1'b1;
    chk_event_mask[AKB_EV_IND_HIT] = 1'b1;
    chk_event_mask[AKB_EV_B_DISC_P3:AKB_EV_PAIR] = '1;
    chk_event_mask[AKB_EV_SC_CHANGE] = 1'b1;
  end

  // --------------------------------------------------------------------------
  // Candidate pairs
  // --------------------------------------------------------------------------
  // The checker forms each hart's next candidate from the P0 pair and the L0
  // ports, and follows the overrides with the design's next PCs.
  logic        chk_key;
  logic        chk_leave;
  logic [46:0] chk_key_pc;
  logic [46:0] chk_next_a;
  logic [46:0] chk_next_b;
  logic        chk_next_bv;
  logic [ 1:0] chk_cand_valid_q;
  logic [46:0] chk_cand_a_q     [2];
  logic [46:0] chk_cand_b_q     [2];
  logic [ 1:0] chk_cand_bv_q;

  assign chk_key = pipe_valid_p0[1];
  assign chk_key_pc = chk_key ? pipe_pc_p0[93:47] : pipe_pc_p0[46:0];
  assign chk_leave = pipe_valid_p0[1] && !pipe_blank_p0 && l0_hit_p0[0]
                  && (l0_next_pc_p0[46:0] != pipe_pc_p0[93:47]);

  always_comb begin
    if (chk_leave) begin
      chk_next_a  = l0_next_pc_p0[46:0];
      chk_next_b  = l0_an_pc_p0[46:0];
      chk_next_bv = l0_an_valid_p0[0] && (chk_next_b[4] != chk_next_a[4]);
    end else if (!pipe_blank_p0 && l0_hit_p0[chk_key]) begin
      chk_next_a  = l0_next_pc_p0[chk_key*47+:47];
      chk_next_b  = l0_an_pc_p0[chk_key*47+:47];
      chk_next_bv = l0_an_valid_p0[chk_key] && (chk_next_b[4] != chk_next_a[4]);
    end else begin
      chk_next_a  = {chk_key_pc[46:4] + 43'd1, 4'd0};
      chk_next_b  = {chk_key_pc[46:4] + 43'd2, 4'd0};
      chk_next_bv = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_cand_valid_q <= 2'b00;
      chk_cand_bv_q    <= 2'b00;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (ftq_rd_valid_rd[h]) begin
          chk_cand_valid_q[h] <= 1'b0;
        end else if (pipe_p3_override && pipe_hart_p3 == 1'(h)) begin
          chk_cand_valid_q[h] <= 1'b1;
          chk_cand_a_q[h]     <= pipe_next_pc_p3;
          chk_cand_bv_q[h]    <= 1'b0;
        end else if (pipe_p1_override && pipe_hart_p1 == 1'(h)) begin
          chk_cand_valid_q[h] <= 1'b1;
          chk_cand_a_q[h]     <= pipe_next_pc_p1;
          chk_cand_bv_q[h]    <= 1'b0;
        end else if (pipe_valid_p0[0] && pipe_hart_p0 == 1'(h)) begin
          chk_cand_valid_q[h] <= 1'b1;
          chk_cand_a_q[h]     <= chk_next_a;
          chk_cand_b_q[h]     <= chk_next_b;
          chk_cand_bv_q[h]    <= chk_next_bv;
        end
      end
    end
  end

  ap_candidate_a :
  assert property (pipe_valid_p0[0] && chk_cand_valid_q[pipe_hart_p0]
                   |-> pipe_pc_p0[46:0] == chk_cand_a_q[pipe_hart_p0])
  else
    $error(
        "hart %0d issued A at %h, the candidate rule gives %h",
        pipe_hart_p0,
        pipe_pc_p0[46:0],
        chk_cand_a_q[pipe_hart_p0]
    );

  ap_candidate_b :
  assert property (pipe_valid_p0[1] && !pipe_blank_p0 && chk_cand_valid_q[pipe_hart_p0]
                   |-> chk_cand_bv_q[pipe_hart_p0] && pipe_pc_p0[93:47] == chk_cand_b_q[pipe_hart_p0])
  else $error("hart %0d issued B at %h without that candidate B", pipe_hart_p0, pipe_pc_p0[93:47]);

  ap_candidate_b_taken :
  assert property (pipe_valid_p0[0] && !pipe_blank_p0 && chk_cand_valid_q[pipe_hart_p0]
                   && chk_cand_bv_q[pipe_hart_p0] && pipe_credit2_p0[pipe_hart_p0]
                   |-> pipe_valid_p0[1])
  else $error("hart %0d left out a candidate B with credit for two blocks", pipe_hart_p0);

  // --------------------------------------------------------------------------
  // Return stack top that B sees after A's final operation
  // --------------------------------------------------------------------------
  logic [AKB_CS_W-1:0] chk_a_slot1;
  logic [         2:0] chk_a_type1;
  logic                chk_a_push;
  logic                chk_a_pop;
  logic [         4:0] chk_a_fall;
  logic [        46:0] chk_a_pc;
  logic [        46:0] chk_a_ret;
  logic [        46:0] chk_b_top;
  logic [AKB_CS_W-1:0] chk_b_slot1;

  assign chk_a_slot1 = pipe_cmt_entry[AKB_CE_SLOT_LSB+AKB_CS_W+:AKB_CS_W];
  assign chk_b_slot1 = pipe_cmt_entry[CE_W+AKB_CE_SLOT_LSB+AKB_CS_W+:AKB_CS_W];
  assign chk_a_type1 = chk_a_slot1[AKB_CS_TYPE_LSB+:3];
  assign chk_a_push = chk_a_slot1[AKB_CS_TAKEN_BIT]
                   && (chk_a_type1 == AKB_BR_CALL || chk_a_type1 == AKB_BR_ICALL);
  assign chk_a_pop = chk_a_slot1[AKB_CS_TAKEN_BIT] && (chk_a_type1 == AKB_BR_RET);
  assign chk_a_pc = pipe_cmt_entry[AKB_CE_PC_LSB+:47];
  assign chk_a_fall = {1'b0, chk_a_slot1[AKB_CS_OFF_LSB+:4]}
                    + (chk_a_slot1[AKB_CS_CMP_BIT] ? 5'd1 : 5'd2);
  assign chk_a_ret = {chk_a_pc[46:4] + 43'(chk_a_fall[4]), chk_a_fall[3:0]};
  assign chk_b_top = chk_a_push ? chk_a_ret : chk_a_pop ? chk_ras_next_p3_q : chk_ras_top_p3_q;

  // --------------------------------------------------------------------------
  // Known control
  // --------------------------------------------------------------------------
  ap_control_known :
  assert property (!$isunknown(
      {pipe_valid_p0, pipe_valid_p1, pipe_valid_p2, pipe_valid_p3, pipe_cmt_valid, pipe_park_valid}
  ))
  else $error("pipeline valid bits unknown");

  ap_p0_known :
  assert property (pipe_valid_p0[0] |-> !$isunknown(
      {pipe_hart_p0, pipe_pc_p0[46:0], pipe_blank_p0}
  ))
  else $error("P0 block fields unknown");

  ap_p0_b_known :
  assert property (pipe_valid_p0[1] |-> !$isunknown(pipe_pc_p0[93:47]))
  else $error("P0 B PC unknown");

  ap_override_known :
  assert property (!$isunknown({pipe_p1_override, pipe_p1_disc_b, pipe_p3_override}))
  else $error("override unknown");

  ap_commit_known :
  assert property (pipe_cmt_valid[0] |-> !$isunknown({pipe_cmt_hart, pipe_cmt_idx, pipe_cmt_role}))
  else $error("commit hart, index or role unknown");

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------
  ap_lane1_with_lane0 :
  assert property ((!pipe_valid_p0[1] || pipe_valid_p0[0]) && (!pipe_valid_p1[1] || pipe_valid_p1[0])
                   && (!pipe_valid_p2[1] || pipe_valid_p2[0]) && (!pipe_valid_p3[1] || pipe_valid_p3[0])
                   && (!pipe_cmt_valid[1] || pipe_cmt_valid[0]))
  else $error("lane 1 valid without lane 0");

  ap_pair_halves :
  assert property (pipe_valid_p0[1] |-> pipe_pc_p0[51] != pipe_pc_p0[4])
  else $error("P0 pair blocks in one half");

  ap_blank_pair_sequential :
  assert property (pipe_valid_p0[1] && pipe_blank_p0
                   |-> pipe_pc_p0[93:47] == {pipe_pc_p0[46:4] + 43'd1, 4'd0})
  else $error("blank pair B is not the sequential successor of A");

  // --------------------------------------------------------------------------
  // P0 issue
  // --------------------------------------------------------------------------
  ap_issue_pc_valid :
  assert property (pipe_valid_p0[0] |-> pipe_pc_valid_p0[pipe_hart_p0])
  else $error("P0 issue for hart %0d without a valid PC", pipe_hart_p0);

  ap_issue_not_repairing :
  assert property (pipe_valid_p0[0] |-> !ftq_rd_valid_rd[pipe_hart_p0] && !hist_repairing[pipe_hart_p0])
  else $error("P0 issue for hart %0d during its redirect or repair", pipe_hart_p0);

  ap_issue_not_parked :
  assert property (pipe_valid_p0[0] |-> !pipe_park_valid[pipe_hart_p0])
  else $error("P0 issue for hart %0d with its park register full", pipe_hart_p0);

  ap_issue_not_held :
  assert property (pipe_valid_p0[0] |-> !ctl_hart_hold)
  else $error("P0 issue during the hart-mode hold");

  // The cycle in which the new hart mode applies issues nothing and leaves
  // a PC valid only where a redirect was taken in it
  logic chk_two_hart_q;
  logic chk_mode_apply;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_two_hart_q <= 1'b0;
    end else begin
      chk_two_hart_q <= ctl_two_hart;
    end
  end

  assign chk_mode_apply = (ctl_two_hart != chk_two_hart_q);

  ap_mode_apply_idle :
  assert property (chk_mode_apply |-> !pipe_valid_p0[0])
  else $error("P0 issue for hart %0d in the cycle of a hart-mode change", pipe_hart_p0);

  ap_mode_apply_pc_valid :
  assert property (chk_mode_apply |=> pipe_pc_valid_p0 == $past(ftq_rd_valid_rd))
  else $error("PC-valid bits %b after a hart-mode change", pipe_pc_valid_p0);

  cp_mode_apply :
  cover property (chk_mode_apply);

  ap_issue_one_hart :
  assert property (pipe_valid_p0[0] && !ctl_two_hart |-> pipe_hart_p0 == 1'b0)
  else $error("P0 issue for hart 1 in one-hart mode");

  ap_issue_credit :
  assert property (pipe_valid_p0[0] && !pipe_first_p0[pipe_hart_p0]
                   |-> chk_free[pipe_hart_p0] > 6'(chk_inflight[pipe_hart_p0]) + 6'd1)
  else $error("P0 issue for hart %0d without a credit", pipe_hart_p0);

  ap_pair_credit :
  assert property (pipe_valid_p0[1]
                   |-> chk_free[pipe_hart_p0] > 6'(chk_inflight[pipe_hart_p0]) + 6'd2
                       && !pipe_first_p0[pipe_hart_p0])
  else $error("P0 pair for hart %0d without credit for two blocks", pipe_hart_p0);

  for (genvar h = 0; h < 2; h++) begin : g_credit2
    ap_credit2_exact :
    assert property (pipe_credit2_p0[h] == (chk_free[h] > 6'(chk_inflight[h]) + 6'd2))
    else $error("hart %0d credit for two blocks differs from the FTQ free count", h);
  end

  ap_restart_alone :
  assert property (pipe_valid_p0[0] && pipe_first_p0[pipe_hart_p0] |-> !pipe_valid_p0[1])
  else $error("restart block issued with a second block");

  ap_issue_blank :
  assert property (pipe_valid_p0[0] |-> pipe_blank_p0 == (ctl_sweep || ctl_drain))
  else $error("P0 blank bit disagrees with sweep and drain");

  ap_issue_eligible :
  assert property (pipe_valid_p0[0] |-> pipe_eligible_p0[pipe_hart_p0])
  else $error("P0 issue for an ineligible hart");

  ap_issue_any_eligible :
  assert property ((pipe_eligible_p0 != 2'b00) |-> pipe_valid_p0[0])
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

  cp_two_restarts_exe :
  cover property (ftq_rd_valid_rd == 2'b11 && ftq_rd_exe_rd == 2'b10);

  ap_restart_pc :
  assert property (pipe_valid_p0[0] && pipe_first_p0[pipe_hart_p0]
                   |-> pipe_pc_p0[46:0] == chk_restart_pc_q[pipe_hart_p0])
  else $error("first block after a redirect does not start at the redirect target");

  // --------------------------------------------------------------------------
  // Training slot
  // --------------------------------------------------------------------------
  ap_train_slot_level :
  assert property (pipe_train_take_p0 |-> trn_level_high)
  else $error("training slot taken while the update buffer is below its level");

  ap_train_slot_idle :
  assert property (pipe_train_take_p0 |-> !pipe_valid_p0[0])
  else $error("P0 issue in a training slot");

  ap_train_slot_spacing :
  assert property (pipe_train_take_p0 |=> !pipe_train_take_p0 [* 3])
  else $error("training slots closer than four cycles");

  // --------------------------------------------------------------------------
  // Stages
  // --------------------------------------------------------------------------
  for (genvar l = 0; l < 2; l++) begin : g_stage
    ap_p1_from_p0 :
    assert property (pipe_valid_p1[l] |-> $past(
        pipe_valid_p0[l]
    ) && ($past(
        pipe_hart_p0
    ) == pipe_hart_p1))
    else $error("P1 lane %0d without a P0 issue", l);

    ap_p1_pc :
    assert property (pipe_valid_p1[l] |-> pipe_pc_p1[l*47+:47] == $past(pipe_pc_p0[l*47+:47]))
    else $error("P1 lane %0d PC differs from its P0 issue", l);

    ap_p2_from_p1 :
    assert property (pipe_valid_p2[l] |-> $past(
        pipe_valid_p1[l]
    ) && ($past(
        pipe_hart_p1
    ) == pipe_hart_p2))
    else $error("P2 lane %0d without a P1 block", l);

    ap_p3_from_p2 :
    assert property (pipe_valid_p3[l] |-> $past(
        pipe_valid_p2[l]
    ) && ($past(
        pipe_hart_p2
    ) == pipe_hart_p3))
    else $error("P3 lane %0d without a P2 block", l);

    ap_reach_valid :
    assert property (pipe_valid_p1[l] |-> (pipe_reach_p1[l*2+:2] & ~pipe_slot_valid_p1[l*2+:2]) == 2'b00)
    else $error("P1 lane %0d reaches a slot that is not usable", l);

    ap_taken_reach :
    assert property (pipe_valid_p1[l] |-> (pipe_taken_p1[l*2+:2] & ~pipe_reach_p1[l*2+:2]) == 2'b00)
    else $error("P1 lane %0d takes a slot that is not reached", l);

    ap_taken_first :
    assert property (pipe_valid_p1[l] && pipe_taken_p1[l*2] |-> !pipe_reach_p1[l*2+1])
    else $error("P1 lane %0d reaches slot 1 behind a taken slot 0", l);
  end

  ap_p1_override_valid :
  assert property (pipe_p1_override |-> pipe_valid_p1[0] && !pipe_blank_p1)
  else $error("P1 override without a non-blank P1 block");

  ap_p3_override_valid :
  assert property (pipe_p3_override |-> pipe_valid_p3[0] && !pipe_blank_p3)
  else $error("P3 override without a non-blank P3 block");

  ap_blank_no_slots :
  assert property (pipe_valid_p1[0] && pipe_blank_p1
                   |-> (pipe_slot_valid_p1 == 4'b0) && (pipe_reach_p1 == 4'b0) && (pipe_taken_p1 == 4'b0))
  else $error("blank P1 pair carries slots");

  // --------------------------------------------------------------------------
  // P1 checks
  // --------------------------------------------------------------------------
  // The next A that P0 computed after the pair, before any override of the
  // same cycle replaced it
  logic [46:0] chk_expect_p1_q;
  logic        chk_disc_b;
  logic        chk_last_b;
  logic [46:0] chk_last_next;

  always_ff @(posedge clk) begin
    chk_expect_p1_q <= chk_next_a;
  end

  assign chk_disc_b = pipe_valid_p1[1] && !pipe_blank_p1
                   && (pipe_lane_next_p1[46:0] != pipe_pc_p1[93:47]);
  assign chk_last_b = pipe_valid_p1[1] && !chk_disc_b;
  assign chk_last_next = chk_last_b ? pipe_lane_next_p1[93:47] : pipe_lane_next_p1[46:0];

  ap_p1_disc_b :
  assert property (pipe_p1_disc_b == chk_disc_b)
  else
    $error(
        "P1 discard of B %b, with A's P1 next PC %h and B's PC %h",
        pipe_p1_disc_b,
        pipe_lane_next_p1[46:0],
        pipe_pc_p1[93:47]
    );

  ap_p1_override_last :
  assert property (pipe_p1_override
                   == (pipe_valid_p1[0] && !pipe_blank_p1 && (chk_last_next != chk_expect_p1_q)))
  else
    $error(
        "P1 override %b, with the last block's P1 next PC %h and the next A %h",
        pipe_p1_override,
        chk_last_next,
        chk_expect_p1_q
    );

  ap_p1_override_pc :
  assert property (pipe_p1_override |-> pipe_next_pc_p1 == chk_last_next)
  else $error("P1 override restarts at %h, not at the last block's P1 next PC", pipe_next_pc_p1);

  ap_p1_disc_b_drops :
  assert property (pipe_p1_disc_b |=> !pipe_valid_p2[1])
  else $error("B discarded in P1 reaches P2");

  cp_p1_disc_b :
  cover property (pipe_p1_disc_b && pipe_p1_override);

  cp_p1_disc_b_alone :
  cover property (pipe_p1_disc_b && !pipe_p1_override);

  cp_p1_override_b :
  cover property (pipe_p1_override && chk_last_b);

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
                     |=> !(pipe_valid_p1[0] && (pipe_hart_p1 == 1'(h))))
    else $error("hart %0d P0 block survives a P1 override", h);
  end

  // --------------------------------------------------------------------------
  // Commit bus and park registers
  // --------------------------------------------------------------------------
  ap_commit_free :
  assert property (pipe_cmt_valid[0] |-> chk_free[pipe_cmt_hart] > 6'(pipe_cmt_valid[1]))
  else $error("commit for hart %0d without enough free entries", pipe_cmt_hart);

  ap_commit_tail :
  assert property (pipe_cmt_valid[0] |-> pipe_cmt_idx[5:0] == chk_tail[pipe_cmt_hart])
  else $error("commit index is not the tail of hart %0d", pipe_cmt_hart);

  ap_commit_idx1 :
  assert property (pipe_cmt_valid[1] |-> pipe_cmt_idx[11:6] == chk_idx1)
  else $error("lane 1 commit index %0d does not follow lane 0", pipe_cmt_idx[11:6]);

  ap_commit_roles :
  assert property (pipe_cmt_valid[0]
                   |-> pipe_cmt_role == (pipe_cmt_valid[1] ? {AKB_ROLE_SECOND, AKB_ROLE_FIRST}
                                                           : {AKB_ROLE_ALONE, AKB_ROLE_ALONE}))
  else $error("commit roles %b disagree with the committed lanes", pipe_cmt_role);

  ap_commit_chain :
  assert property (pipe_cmt_valid[1]
                   |-> pipe_cmt_entry[AKB_CE_NEXT_LSB+:47] == pipe_cmt_entry[CE_W+AKB_CE_PC_LSB+:47])
  else $error("committed A's next PC differs from B's PC");

  ap_commit_one_source :
  assert property ($onehot0({pipe_p3_commit, pipe_park_commit}))
  else $error("two commit sources in one cycle");

  ap_commit_p3 :
  assert property (pipe_p3_commit
                   |-> pipe_valid_p3[0] && !ftq_rd_valid_rd[pipe_hart_p3]
                       && (pipe_cmt_hart == pipe_hart_p3) && (pipe_cmt_entry[CE_W-1:0] == pipe_blk_p3[CE_W-1:0]))
  else $error("P3 commit does not carry the surviving P3 block");

  ap_commit_b :
  assert property (pipe_p3_commit |-> pipe_cmt_valid[1] == (pipe_valid_p3[1] && !pipe_fail_p3[0]))
  else $error("lane 1 commit disagrees with the P3 check of A");

  ap_commit_b_entry :
  assert property (pipe_cmt_valid[1] |-> pipe_cmt_entry[2*CE_W-1:CE_W] == pipe_blk_p3[2*CE_W-1:CE_W])
  else $error("lane 1 commit does not carry the P3 B block");

  ap_commit_b_ras :
  assert property (pipe_cmt_valid[1] && chk_b_slot1[AKB_CS_TAKEN_BIT]
                   && (chk_b_slot1[AKB_CS_TYPE_LSB+:3] == AKB_BR_RET)
                   |-> pipe_cmt_target[141+:47] == chk_b_top)
  else
    $error(
        "B's return target %h is not the top after A's final operation %h",
        pipe_cmt_target[141+:47],
        chk_b_top
    );

  for (genvar l = 0; l < 2; l++) begin : g_blank
    ap_commit_blank :
    assert property (pipe_cmt_valid[l] && pipe_cmt_entry[l*CE_W+AKB_CE_BLANK_BIT]
                     |-> !pipe_cmt_entry[l*CE_W+AKB_CE_SLOT_LSB+AKB_CS_VALID_BIT]
                         && !pipe_cmt_entry[l*CE_W+AKB_CE_SLOT_LSB+AKB_CS_W+AKB_CS_VALID_BIT]
                         && (pipe_cmt_entry[l*CE_W+AKB_CE_END_LSB+:4] == 4'hf)
                         && !pipe_cmt_entry[l*CE_W+AKB_CE_CROSS_BIT])
    else $error("blank commit on lane %0d carries slots or a short end", l);
  end

  // SC bits only in conditional NON_BIASED slots, and a change only where the
  // SC was confident and took the slot's neural source
  for (genvar k = 0; k < 4; k++) begin : g_sc_bits
    localparam int BASE = (k / 2) * CE_W + AKB_CE_SLOT_LSB + (k % 2) * AKB_CS_W;

    logic chk_sc_slot;

    assign chk_sc_slot = pipe_cmt_entry[BASE+AKB_CS_VALID_BIT]
                       && (pipe_cmt_entry[BASE+AKB_CS_TYPE_LSB+:3] == AKB_BR_COND)
                       && (pipe_cmt_entry[BASE+AKB_CS_STAT_LSB+:2] == AKB_ST_NON_BIASED);

    ap_commit_sc_bits :
    assert property (pipe_cmt_valid[k/2] && !chk_sc_slot
                     |-> pipe_cmt_entry[BASE+AKB_CS_SCS_BIT+:3] == 3'b000)
    else $error("slot %0d commits SC bits without a NON_BIASED conditional slot", k);

    ap_commit_sc_change :
    assert property (pipe_cmt_valid[k/2] && pipe_cmt_entry[BASE+AKB_CS_SCF_BIT]
                     |-> pipe_cmt_entry[BASE+AKB_CS_SCC_BIT]
                         && (pipe_cmt_entry[BASE+AKB_CS_SRC_LSB+:2] == AKB_SRC_NEURAL))
    else $error("slot %0d commits an SC change without its confidence or neural source", k);
  end

  ap_free_range :
  assert property ((32'(chk_free[0]) <= FTQ_DEPTH) && (32'(chk_free[1]) <= FTQ_DEPTH))
  else $error("ftq_free above the FTQ depth");

  for (genvar h = 0; h < 2; h++) begin : g_park
    ap_park_first :
    assert property (pipe_park_load[h] |-> chk_first_p3_q && !pipe_valid_p3[1])
    else $error("hart %0d parks a block that is not a lone first block after a redirect", h);

    ap_park_load_empty :
    assert property (pipe_park_load[h] |-> !pipe_park_valid[h])
    else $error("hart %0d park register loaded while full", h);

    ap_park_alone :
    assert property (pipe_park_valid[h] |-> !chk_stage_busy[h])
    else $error("hart %0d has blocks in flight behind its park register", h);

    ap_park_commit_free :
    assert property (pipe_park_commit[h] |-> pipe_park_valid[h] && (chk_free[h] != 6'd0)
                                             && (pipe_cmt_valid == 2'b01))
    else $error("hart %0d park register commits without a free entry or with two lanes", h);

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
  assert property (((|pipe_valid_p1) && !pipe_blank_p1) || ((|pipe_valid_p2) && !pipe_blank_p2)
                   || ((|pipe_valid_p3) && !pipe_blank_p3) |-> pipe_nonblank_busy)
  else $error("non-blank block in flight without pipe_nonblank_busy");

  ap_events_unused :
  assert property ((pipe_events & ~chk_event_mask) == 26'd0)
  else $error("pipe_events drives a bit it does not own");

  ap_events_pair :
  assert property ($onehot0(
      pipe_events[AKB_EV_B_OUT_RESTART:AKB_EV_PAIR]
  ) && ((|pipe_events[AKB_EV_B_OUT_RESTART:AKB_EV_PAIR]) == pipe_valid_p0[0]) &&
      (pipe_events[AKB_EV_PAIR] == pipe_valid_p0[1]))
  else $error("P0 issue without exactly one of PAIR and the B_OUT events");

  ap_events_restart :
  assert property (pipe_valid_p0[0] && pipe_first_p0[pipe_hart_p0] |-> pipe_events[AKB_EV_B_OUT_RESTART])
  else $error("restart block not counted as B_OUT_RESTART");

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  cp_both_eligible :
  cover property (pipe_eligible_p0 == 2'b11);

  cp_pair :
  cover property (pipe_valid_p0 == 2'b11 && !pipe_blank_p0);

  cp_pair_credit :
  cover property (pipe_events[AKB_EV_B_OUT_CREDIT]);

  cp_pair_commit :
  cover property (pipe_cmt_valid == 2'b11);

  cp_train_lost :
  cover property (pipe_train_take_p0 && (pipe_eligible_p0 == 2'b00) && pipe_events[AKB_EV_TRAIN_SLOT]);

  cp_first_no_free :
  cover property (pipe_valid_p0[0] && pipe_first_p0[pipe_hart_p0] && (chk_free[pipe_hart_p0] == 6'd0));

  cp_p1_override :
  cover property (pipe_p1_override);

  cp_p3_override_a :
  cover property (pipe_p3_override && pipe_fail_p3[0] && pipe_valid_p3[1]);

  cp_p3_override_b :
  cover property (pipe_p3_override && !pipe_fail_p3[0]);

  cp_p1_and_p3_override :
  cover property (pipe_p1_override && pipe_p3_override && (pipe_hart_p1 == pipe_hart_p3));

  cp_blank_commit :
  cover property (pipe_cmt_valid[0] && pipe_cmt_entry[AKB_CE_BLANK_BIT]);

  cp_redirect_both :
  cover property (ftq_rd_valid_rd == 2'b11);

  cp_credit2_short :
  cover property (pipe_valid_p0[0] && !pipe_credit2_p0[pipe_hart_p0]);

endmodule
