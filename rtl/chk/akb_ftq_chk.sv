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
    input logic [         11:0] ftq_head_q,
    input logic [         11:0] ftq_tail_q,
    input logic [         11:0] ftq_fptr_q,
    input logic [         13:0] ftq_count_q,
    input logic [         13:0] ftq_pend_q,
    input logic [         13:0] ftq_size,
    input logic [         11:0] ftq_base,
    input logic [         11:0] ftq_last,
    input logic [FTQ_DEPTH-1:0] ftq_vld_q,
    input logic [         63:0] ftq_discard,
    input logic                 ftq_empty,
    input logic [         11:0] ftq_free,

    // Fetch
    input logic        fetch_valid_o,
    input logic        fetch_hart_o,
    input logic [ 5:0] fetch_ftq_idx_o,
    input logic [47:0] fetch_pc_o,
    input logic [ 3:0] fetch_end_o,
    input logic        fetch_cross_o,
    input logic [ 1:0] fetch_slot_valid_o,
    input logic [ 7:0] fetch_slot_offset_o,
    input logic [ 1:0] fetch_slot_taken_o,
    input logic [47:0] fetch_next_pc_o,
    input logic        fetch_stall_i,

    // Redirect and retire ports
    input logic        dec_valid_i,
    input logic        dec_hart_i,
    input logic  [5:0] dec_ftq_idx_i,
    input logic        exe_valid_i,
    input logic        exe_hart_i,
    input logic  [5:0] exe_ftq_idx_i,
    input logic  [2:0] exe_type_i,
    input logic        ret_valid_i,
    input logic        ret_hart_i,
    input logic  [5:0] ret_ftq_idx_i,

    // Commit, redirect and retire
    input logic        pipe_cmt_valid,
    input logic        pipe_cmt_hart,
    input logic  [1:0] ftq_rd_valid_rd,
    input logic  [1:0] ftq_rd_all_rd,
    input logic [11:0] ftq_rd_idx_rd,
    input logic  [1:0] ftq_rd_ckpt_valid_rd,
    input logic  [3:0] ftq_rd_ras_op_rd,
    input logic        ftq_rt_valid,
    input logic        ftq_rt_hart,
    input logic  [5:0] ftq_rt_idx,
    input logic        ftq_rt_ignored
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
  assert property ((ctl_two_hart != ftq_two_hart_q) |-> ftq_empty && !pipe_cmt_valid)
  else $error("hart mode changed with entries held or a commit");

  // ===========================================================================
  // Commit
  // ===========================================================================
  ap_commit_free :
  assert property (pipe_cmt_valid |-> chk_count[pipe_cmt_hart] < chk_size[pipe_cmt_hart])
  else $error("commit of hart %0d with no free entry", pipe_cmt_hart);

  ap_commit_not_redirected :
  assert property (pipe_cmt_valid |-> !ftq_rd_valid_rd[pipe_cmt_hart])
  else $error("commit of hart %0d in the cycle of its redirect", pipe_cmt_hart);

  // ===========================================================================
  // Fetch request
  // ===========================================================================
  ap_fetch_known :
  assert property (!$isunknown(fetch_valid_o))
  else $error("fetch_valid_o unknown");

  ap_fetch_held_entry :
  assert property (fetch_valid_o |-> ftq_vld_q[fetch_ftq_idx_o])
  else $error("fetch request for entry %0d that is not held", fetch_ftq_idx_o);

  ap_fetch_stable :
  assert property (fetch_valid_o && fetch_stall_i |=>
                   ftq_discard[fetch_ftq_idx_o] ||
                   (fetch_valid_o && $stable(
      fetch_hart_o
  ) && $stable(
      fetch_ftq_idx_o
  ) && $stable(
      fetch_pc_o
  ) && $stable(
      fetch_end_o
  ) && $stable(
      fetch_cross_o
  ) && $stable(
      fetch_slot_valid_o
  ) && $stable(
      fetch_slot_offset_o
  ) && $stable(
      fetch_slot_taken_o
  ) && $stable(
      fetch_next_pc_o
  )))
  else $error("fetch request changed while stalled");

  ap_fetch_hart_mode :
  assert property (fetch_valid_o && !ftq_two_hart_q |-> !fetch_hart_o)
  else $error("fetch request of hart 1 in one-hart mode");

  // ===========================================================================
  // Redirect and retire
  // ===========================================================================
  ap_rd_after_ready :
  assert property ((ftq_rd_valid_rd != 2'b00) |-> $past(ctl_ready))
  else $error("redirect taken from a cycle before ready");

  ap_rt_after_ready :
  assert property (ftq_rt_valid |-> $past(ctl_ready))
  else $error("retire taken from a cycle before ready");

  ap_rt_names_head :
  assert property (!ftq_rt_ignored)
  else $error("retire does not name the head entry of its hart");

  ap_rt_held :
  assert property (ftq_rt_valid |-> ftq_vld_q[ftq_rt_idx] && (ftq_rt_idx == chk_head[ftq_rt_hart]))
  else $error("retire output for entry %0d that is not the head", ftq_rt_idx);

  // ===========================================================================
  // Retire port rule
  // ===========================================================================
  ap_rt_not_with_dec :
  assert property (ret_valid_i && dec_valid_i && (dec_hart_i == ret_hart_i) |->
                   dec_ftq_idx_i != ret_ftq_idx_i)
  else $error("retire of hart %0d entry %0d with a decode redirect of that entry",
              ret_hart_i, ret_ftq_idx_i);

  ap_rt_not_with_exe :
  assert property (ret_valid_i && exe_valid_i && (exe_hart_i == ret_hart_i) &&
                   (exe_type_i != AKB_RD_FLUSH_ALL) |-> exe_ftq_idx_i != ret_ftq_idx_i)
  else $error("retire of hart %0d entry %0d with an execute redirect of that entry",
              ret_hart_i, ret_ftq_idx_i);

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
  cover property (fetch_valid_o && fetch_stall_i ##1 ftq_discard[fetch_ftq_idx_o]);

  cp_retire_after_redirect :
  cover property (ret_valid_i && ftq_rd_valid_rd[ret_hart_i] && !ftq_rd_all_rd[ret_hart_i] &&
                  (ftq_rd_idx_rd[ret_hart_i*6+:6] == ret_ftq_idx_i) ##1 ftq_rt_valid);

  cp_flush_all_other_hart_retire :
  cover property (ftq_rt_valid && ftq_rd_all_rd[!ftq_rt_hart]);

  cp_flush_all_with_retire :
  cover property (ftq_rt_valid && ftq_rd_all_rd[ftq_rt_hart]);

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
  end

endmodule
