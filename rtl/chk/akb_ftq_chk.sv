// =============================================================================
// akb_ftq_chk.sv
// Bound checker for the fetch target queue
// =============================================================================

module akb_ftq_chk #(
    parameter int FTQ_DEPTH = 48
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_ready,
    input logic ctl_two_hart,
    input logic ftq_two_hart_q,

    // Queue state
    input logic [           11:0] ftq_head_q,
    input logic [           11:0] ftq_tail_q,
    input logic [           11:0] ftq_fptr_q,
    input logic [           13:0] ftq_count_q,
    input logic [           13:0] ftq_pend_q,
    input logic [           13:0] ftq_size,
    input logic [           11:0] ftq_base,
    input logic [           11:0] ftq_last,
    input logic [  FTQ_DEPTH-1:0] ftq_vld_q,
    input logic [2*FTQ_DEPTH-1:0] ftq_role_q,
    input logic [           63:0] ftq_discard,
    input logic                   ftq_empty,
    input logic [           11:0] ftq_free,

    // Fetch
    input logic [ 1:0] fetch_valid_o,
    input logic        fetch_hart_o,
    input logic [11:0] fetch_ftq_idx_o,
    input logic [ 3:0] fetch_role_o,
    input logic [95:0] fetch_pc_o,
    input logic [ 7:0] fetch_end_o,
    input logic [ 1:0] fetch_cross_o,
    input logic [ 3:0] fetch_slot_valid_o,
    input logic [15:0] fetch_slot_offset_o,
    input logic [ 3:0] fetch_slot_taken_o,
    input logic [95:0] fetch_next_pc_o,
    input logic [ 1:0] fetch_stall_i,

    // Redirect and retire ports
    input logic        dec_valid_i,
    input logic        dec_hart_i,
    input logic [ 5:0] dec_ftq_idx_i,
    input logic        exe_valid_i,
    input logic        exe_hart_i,
    input logic [ 5:0] exe_ftq_idx_i,
    input logic [ 2:0] exe_type_i,
    input logic [ 1:0] ret_valid_i,
    input logic        ret_hart_i,
    input logic [11:0] ret_ftq_idx_i,

    // Commit, redirect and retire
    input logic [ 1:0] pipe_cmt_valid,
    input logic        pipe_cmt_hart,
    input logic [ 3:0] pipe_cmt_role,
    input logic [ 1:0] ftq_rd_valid_rd,
    input logic [ 1:0] ftq_rd_all_rd,
    input logic [ 1:0] ftq_rd_exe_rd,
    input logic [ 1:0] ftq_bdisc_rd,
    input logic [11:0] ftq_rd_idx_rd,
    input logic [ 1:0] ftq_rd_ckpt_valid_rd,
    input logic [ 3:0] ftq_rd_ras_op_rd,
    input logic [ 1:0] ftq_rt_valid,
    input logic        ftq_rt_hart,
    input logic [11:0] ftq_rt_idx,
    input logic [ 3:0] ftq_rt_role,
    input logic [ 1:0] ftq_rt_ignored
);

  `include "akb_defs.vh"

  default clocking chk_cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [6:0] chk_count[2];
  logic [6:0] chk_pend [2];
  logic [6:0] chk_size [2];
  logic [5:0] chk_head [2];
  logic [5:0] chk_tail [2];
  logic [5:0] chk_fptr [2];
  logic [5:0] chk_base [2];
  logic [5:0] chk_last [2];

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      chk_count[h] = ftq_count_q[h*7+:7];
      chk_pend[h]  = ftq_pend_q[h*7+:7];
      chk_size[h]  = ftq_size[h*7+:7];
      chk_head[h]  = ftq_head_q[h*6+:6];
      chk_tail[h]  = ftq_tail_q[h*6+:6];
      chk_fptr[h]  = ftq_fptr_q[h*6+:6];
      chk_base[h]  = ftq_base[h*6+:6];
      chk_last[h]  = ftq_last[h*6+:6];
    end
  end

  // ===========================================================================
  // Occupancy and pointers
  // ===========================================================================
  for (genvar h = 0; h < 2; h++) begin : g_hart
    ap_count_max :
    assert property (chk_count[h] <= chk_size[h])
    else $error("hart %0d holds %0d entries in a half of %0d", h, chk_count[h], chk_size[h]);

    ap_pend_max :
    assert property (chk_pend[h] <= chk_count[h])
    else $error("hart %0d has %0d unrequested of %0d held", h, chk_pend[h], chk_count[h]);

    ap_free :
    assert property (ftq_free[h*6+:6] == 6'(chk_size[h] - chk_count[h]))
    else $error("hart %0d free count wrong", h);

    ap_head_range :
    assert property ((h == 0 || ftq_two_hart_q) |->
                     (chk_head[h] >= chk_base[h]) && (chk_head[h] <= chk_last[h]))
    else $error("hart %0d head %0d outside its half", h, chk_head[h]);

    ap_tail_range :
    assert property ((h == 0 || ftq_two_hart_q) |->
                     (chk_tail[h] >= chk_base[h]) && (chk_tail[h] <= chk_last[h]))
    else $error("hart %0d tail %0d outside its half", h, chk_tail[h]);

    ap_fptr_range :
    assert property ((h == 0 || ftq_two_hart_q) |->
                     (chk_fptr[h] >= chk_base[h]) && (chk_fptr[h] <= chk_last[h]))
    else $error("hart %0d fetch pointer %0d outside its half", h, chk_fptr[h]);

    ap_tail_from_head :
    assert property ((h == 0 || ftq_two_hart_q) |->
                     (7'(chk_tail[h]) == ((7'(chk_head[h]) + chk_count[h] <= 7'(chk_last[h])) ?
                                          7'(chk_head[h]) + chk_count[h] :
                                          7'(chk_head[h]) + chk_count[h] - chk_size[h])))
    else $error("hart %0d tail does not follow head and count", h);

    ap_rd_ckpt :
    assert property (ftq_rd_valid_rd[h] && !ftq_rd_all_rd[h] |-> ftq_rd_ckpt_valid_rd[h])
    else $error("hart %0d redirect without the checkpoint of its entry", h);

    ap_rd_all_no_op :
    assert property (ftq_rd_all_rd[h] |-> ftq_rd_valid_rd[h] && (ftq_rd_ras_op_rd[h*2+:2] == 2'd0))
    else $error("hart %0d flush-all with a return-stack operation", h);
  end

  ap_one_hart_idle :
  assert property (!ftq_two_hart_q |-> chk_count[1] == 0)
  else $error("hart 1 holds entries in one-hart mode");

  ap_held_count :
  assert property ($countones(ftq_vld_q) == 32'(chk_count[0]) + 32'(chk_count[1]))
  else $error("held entries %0d differ from the counts", $countones(ftq_vld_q));

  ap_empty :
  assert property (ftq_empty == (ftq_vld_q == '0))
  else $error("ftq_empty disagrees with the held entries");

  ap_mode_change_empty :
  assert property ((ctl_two_hart != ftq_two_hart_q) |-> ftq_empty && (pipe_cmt_valid == 2'b00))
  else $error("hart mode changed with entries held or a commit");

  // ===========================================================================
  // Roles of held entries
  // ===========================================================================
  // A held FIRST is followed by its held SECOND, and a held SECOND follows
  // its held FIRST unless it is the head of its hart.
  function automatic logic [5:0] chk_next(logic [5:0] idx, logic [5:0] base, logic [5:0] last);
    return (idx == last) ? base : idx + 6'd1;
  endfunction

  logic chk_role_bad;
  int   chk_role_idx;

  always_comb begin
    chk_role_bad = 1'b0;
    chk_role_idx = 0;
    for (int e = 0; e < FTQ_DEPTH; e++) begin
      int         h;
      logic [5:0] nx;
      logic [5:0] pv;
      h  = (ftq_two_hart_q && e >= FTQ_DEPTH / 2) ? 1 : 0;
      nx = chk_next(6'(e), chk_base[h], chk_last[h]);
      if (ftq_vld_q[e] && ftq_role_q[e*2+:2] == AKB_ROLE_FIRST &&
          !(ftq_vld_q[nx] && ftq_role_q[nx*2+:2] == AKB_ROLE_SECOND)) begin
        chk_role_bad = 1'b1;
        chk_role_idx = e;
      end
      pv = (6'(e) == chk_base[h]) ? chk_last[h] : 6'(e - 1);
      if (ftq_vld_q[e] && ftq_role_q[e*2+:2] == AKB_ROLE_SECOND && 6'(e) != chk_head[h] &&
          !(ftq_vld_q[pv] && ftq_role_q[pv*2+:2] == AKB_ROLE_FIRST)) begin
        chk_role_bad = 1'b1;
        chk_role_idx = e;
      end
      if (ftq_vld_q[e] && ftq_role_q[e*2+:2] == 2'd3) begin
        chk_role_bad = 1'b1;
        chk_role_idx = e;
      end
    end
  end

  ap_roles :
  assert property (!chk_role_bad)
  else $error("entry %0d breaks the FIRST and SECOND order", chk_role_idx);

  // ===========================================================================
  // Commit
  // ===========================================================================
  logic [6:0] chk_cmt_n;

  assign chk_cmt_n = 7'(pipe_cmt_valid[0]) + 7'(pipe_cmt_valid[1]);

  ap_commit_lanes :
  assert property (pipe_cmt_valid[1] |-> pipe_cmt_valid[0])
  else $error("commit lane 1 without lane 0");

  ap_commit_free :
  assert property (pipe_cmt_valid[0] |->
                   chk_count[pipe_cmt_hart] + chk_cmt_n <= chk_size[pipe_cmt_hart])
  else
    $error(
        "commit of %0d blocks of hart %0d with %0d free",
        chk_cmt_n,
        pipe_cmt_hart,
        chk_size[pipe_cmt_hart] - chk_count[pipe_cmt_hart]
    );

  ap_commit_roles :
  assert property (pipe_cmt_valid[0] |->
                   (pipe_cmt_valid[1] ? (pipe_cmt_role == {AKB_ROLE_SECOND, AKB_ROLE_FIRST}) :
                                        (pipe_cmt_role[1:0] == AKB_ROLE_ALONE)))
  else $error("commit roles %0h do not match the lanes %b", pipe_cmt_role, pipe_cmt_valid);

  ap_commit_not_redirected :
  assert property (pipe_cmt_valid[0] |-> !ftq_rd_valid_rd[pipe_cmt_hart])
  else $error("commit of hart %0d in the cycle of its redirect", pipe_cmt_hart);

  // ===========================================================================
  // Fetch request
  // ===========================================================================
  logic [5:0] chk_f0;
  logic [5:0] chk_f1;
  logic       chk_f_acc0;

  assign chk_f0     = fetch_ftq_idx_o[0+:6];
  assign chk_f1     = fetch_ftq_idx_o[6+:6];
  assign chk_f_acc0 = fetch_valid_o[0] && !fetch_stall_i[0];

  ap_fetch_known :
  assert property (!$isunknown(fetch_valid_o))
  else $error("fetch_valid_o unknown");

  ap_fetch_lanes :
  assert property (fetch_valid_o[1] |-> fetch_valid_o[0])
  else $error("fetch lane 1 without lane 0");

  ap_fetch_held_entry :
  assert property (fetch_valid_o[0] |-> ftq_vld_q[chk_f0])
  else $error("fetch request for entry %0d that is not held", chk_f0);

  ap_fetch_lane1_next :
  assert property (fetch_valid_o[1] |-> ftq_vld_q[chk_f1] && (chk_f1 == chk_next(
      chk_f0, chk_base[fetch_hart_o], chk_last[fetch_hart_o]
  )))
  else $error("fetch lane 1 entry %0d does not follow lane 0 entry %0d", chk_f1, chk_f0);

  ap_fetch_role :
  assert property (fetch_valid_o[0] |->
                   (fetch_role_o[1:0] != 2'd3) &&
                   (!fetch_valid_o[1] || fetch_role_o[3:2] != 2'd3))
  else $error("fetch role %0h is no role", fetch_role_o);

  // A stalled lane 0 stays, and so does a valid lane 1 behind it
  ap_fetch_stable :
  assert property (fetch_valid_o[0] && fetch_stall_i[0] |=> ftq_discard[$past(
      chk_f0
  )] || (fetch_valid_o[0] && $stable(
      fetch_hart_o
  ) && $stable(
      chk_f0
  ) && $stable(
      fetch_role_o[1:0]
  ) && $stable(
      fetch_pc_o[47:0]
  ) && $stable(
      fetch_end_o[3:0]
  ) && $stable(
      fetch_cross_o[0]
  ) && $stable(
      fetch_slot_valid_o[1:0]
  ) && $stable(
      fetch_slot_offset_o[7:0]
  ) && $stable(
      fetch_slot_taken_o[1:0]
  ) && $stable(
      fetch_next_pc_o[47:0]
  )))
  else $error("fetch lane 0 changed while stalled");

  ap_fetch_stable_lane1 :
  assert property (fetch_valid_o[1] && fetch_stall_i[0] |=> ftq_discard[$past(
      chk_f1
  )] || (fetch_valid_o[1] && $stable(
      chk_f1
  ) && $stable(
      fetch_role_o[3:2]
  ) && $stable(
      fetch_pc_o[95:48]
  ) && $stable(
      fetch_next_pc_o[95:48]
  )))
  else $error("fetch lane 1 changed while lane 0 was stalled");

  // A lane 1 left behind is offered next on lane 0
  ap_fetch_carry :
  assert property (fetch_valid_o[1] && chk_f_acc0 && fetch_stall_i[1] |=> ftq_discard[$past(
      chk_f1
  )] || (fetch_valid_o[0] && (chk_f0 == $past(
      chk_f1
  )) && (fetch_hart_o == $past(
      fetch_hart_o
  )) && (fetch_pc_o[47:0] == $past(
      fetch_pc_o[95:48]
  ))))
  else $error("fetch lane 1 left behind was not offered on lane 0");

  ap_fetch_hart_mode :
  assert property (fetch_valid_o[0] && !ftq_two_hart_q |-> !fetch_hart_o)
  else $error("fetch request of hart 1 in one-hart mode");

  // ===========================================================================
  // Redirect and retire
  // ===========================================================================
  ap_rd_after_ready :
  assert property ((ftq_rd_valid_rd != 2'b00) |-> $past(ctl_ready))
  else $error("redirect taken from a cycle before ready");

  ap_rd_exe :
  assert property ((ftq_rd_exe_rd & ~ftq_rd_valid_rd) == 2'b00 && $onehot0(
      ftq_rd_exe_rd
  ) && ((ftq_rd_all_rd & ~ftq_rd_exe_rd) == 2'b00))
  else
    $error(
        "execute redirect flags %b do not match the taken redirects %b",
        ftq_rd_exe_rd,
        ftq_rd_valid_rd
    );

  ap_bdisc_flush_all :
  assert property ((ftq_bdisc_rd & ~ftq_rd_all_rd) == 2'b00)
  else $error("SECOND discard flagged without a flush-all");

  ap_rt_after_ready :
  assert property (ftq_rt_valid[0] |-> $past(ctl_ready))
  else $error("retire taken from a cycle before ready");

  ap_rt_names_head :
  assert property (!ftq_rt_ignored[0])
  else $error("retire lane 0 does not name the head entry of its hart");

  ap_rt_lane1_second :
  assert property (!ftq_rt_ignored[1])
  else $error("retire lane 1 is not the SECOND of the FIRST on lane 0");

  ap_rt_lanes :
  assert property (ftq_rt_valid[1] |->
                   ftq_rt_valid[0] && (ftq_rt_role == {AKB_ROLE_SECOND, AKB_ROLE_FIRST}))
  else $error("retire lanes %b with roles %0h", ftq_rt_valid, ftq_rt_role);

  ap_rt_held :
  assert property (ftq_rt_valid[0] |->
                   ftq_vld_q[ftq_rt_idx[0+:6]] && (ftq_rt_idx[0+:6] == chk_head[ftq_rt_hart]))
  else $error("retire output for entry %0d that is not the head", ftq_rt_idx[0+:6]);

  // ===========================================================================
  // Port rules
  // ===========================================================================
  ap_ret_lanes :
  assert property (ret_valid_i[1] |-> ret_valid_i[0])
  else $error("retire lane 1 without lane 0");

  for (genvar l = 0; l < 2; l++) begin : g_ret_lane
    ap_rt_not_with_dec :
    assert property (ret_valid_i[l] && dec_valid_i && (dec_hart_i == ret_hart_i) |->
                     dec_ftq_idx_i != ret_ftq_idx_i[l*6+:6])
    else
      $error(
          "retire lane %0d of hart %0d entry %0d with a decode redirect of that entry",
          l,
          ret_hart_i,
          ret_ftq_idx_i[l*6+:6]
      );

    ap_rt_not_with_exe :
    assert property (ret_valid_i[l] && exe_valid_i && (exe_hart_i == ret_hart_i) &&
                     (exe_type_i != AKB_RD_FLUSH_ALL) |-> exe_ftq_idx_i != ret_ftq_idx_i[l*6+:6])
    else
      $error(
          "retire lane %0d of hart %0d entry %0d with an execute redirect of that entry",
          l,
          ret_hart_i,
          ret_ftq_idx_i[l*6+:6]
      );
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================
  cp_full0 :
  cover property (chk_count[0] == chk_size[0]);

  cp_full1 :
  cover property (ftq_two_hart_q && chk_count[1] == chk_size[1]);

  cp_both_harts_redirect :
  cover property (ftq_rd_valid_rd == 2'b11);

  cp_withdrawn :
  cover property (fetch_valid_o[0] && fetch_stall_i[0] ##1 ftq_discard[$past(chk_f0)]);

  cp_commit_pair :
  cover property (pipe_cmt_valid == 2'b11);

  cp_fetch_both :
  cover property (fetch_valid_o == 2'b11 && fetch_stall_i == 2'b00);

  cp_fetch_carry :
  cover property (fetch_valid_o == 2'b11 && fetch_stall_i == 2'b10);

  cp_retire_pair :
  cover property (ftq_rt_valid == 2'b11);

  cp_retire_first_alone :
  cover property (ftq_rt_valid == 2'b01 && ftq_rt_role[1:0] == AKB_ROLE_FIRST);

  cp_retire_second_alone :
  cover property (ftq_rt_valid == 2'b01 && ftq_rt_role[1:0] == AKB_ROLE_SECOND);

  cp_bdisc :
  cover property (ftq_bdisc_rd != 2'b00);

  cp_bdisc_with_retire :
  cover property ((ftq_bdisc_rd & ftq_rd_all_rd) != 2'b00 && ftq_rt_valid == 2'b01 &&
                  ftq_bdisc_rd[ftq_rt_hart]);

  cp_retire_after_redirect :
  cover property (ret_valid_i[0] && ftq_rd_valid_rd[ret_hart_i] && !ftq_rd_all_rd[ret_hart_i] &&
                  (ftq_rd_idx_rd[ret_hart_i*6+:6] == ret_ftq_idx_i[0+:6]) ##1 ftq_rt_valid[0]);

  cp_flush_all_other_hart_retire :
  cover property (ftq_rt_valid[0] && ftq_rd_all_rd[!ftq_rt_hart]);

  cp_flush_all_with_retire :
  cover property (ftq_rt_valid[0] && ftq_rd_all_rd[ftq_rt_hart]);

  cp_flush_all_with_pair_retire :
  cover property (ftq_rt_valid == 2'b11 && ftq_rd_all_rd[ftq_rt_hart]);

  // Repair by occupancy of the hart's half when the redirect is accepted:
  // only the named entry held, at least half held, every entry held
  for (genvar h = 0; h < 2; h++) begin : g_repair
    logic repair;

    assign repair = ftq_rd_valid_rd[h] && !ftq_rd_all_rd[h];

    cp_repair_empty :
    cover property (repair && chk_count[h] == 7'd1);

    cp_repair_half :
    cover property (repair && chk_count[h] >= (chk_size[h] >> 1) && chk_count[h] < chk_size[h]);

    cp_repair_full :
    cover property (repair && chk_count[h] == chk_size[h]);

    cp_redirect_at_first :
    cover property (repair && ftq_role_q[ftq_rd_idx_rd[h*6+:6]*2+:2] == AKB_ROLE_FIRST);

    cp_redirect_at_second :
    cover property (repair && ftq_role_q[ftq_rd_idx_rd[h*6+:6]*2+:2] == AKB_ROLE_SECOND);
  end

endmodule
