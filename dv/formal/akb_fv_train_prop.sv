// =============================================================================
// akb_fv_train_prop.sv
// FTQ entries retire and train once, in order
// =============================================================================

module akb_fv_train_prop #(
    parameter int FTQ_DEPTH    = 4,
    // Property groups, so that each can run as a proof of its own
    parameter bit CHECK_RETIRE = 1'b1,
    parameter bit CHECK_JOBS   = 1'b1
) (
    input logic         clk,
    input logic         rst_n,
    input logic         ctl_two_hart,

    // Ports
    input logic         dec_valid_i,
    input logic         dec_hart_i,
    input logic [  5:0] dec_ftq_idx_i,
    input logic [  3:0] dec_offset_i,
    input logic         exe_valid_i,
    input logic         exe_hart_i,
    input logic [  5:0] exe_ftq_idx_i,
    input logic [  3:0] exe_offset_i,
    input logic [  2:0] exe_type_i,
    input logic         ret_valid_i,
    input logic         ret_hart_i,
    input logic [  5:0] ret_ftq_idx_i,
    input logic [  3:0] ret_outcome_i,
    input logic         pipe_cmt_valid,
    input logic         pipe_cmt_hart,
    input logic [335:0] pipe_cmt_entry,

    // FTQ
    input logic [ 11:0] ftq_free,
    input logic [ 13:0] ftq_count,
    input logic         ftq_mode,
    input logic [ 11:0] ftq_tail_idx,
    input logic [ 11:0] ftq_head_idx,
    input logic [  1:0] ftq_rd_valid_rd,
    input logic [  1:0] ftq_rd_all_rd,
    input logic [ 11:0] ftq_rd_idx_rd,
    input logic [  7:0] ftq_rd_off_rd,
    input logic [  1:0] ftq_rd_taken_rd,
    input logic [  5:0] ftq_rd_type_rd,
    input logic         ftq_rt_valid,
    input logic         ftq_rt_hart,
    input logic [  5:0] ftq_rt_idx,
    input logic [335:0] ftq_rt_entry,

    // Training
    input logic         trn_commit_valid,
    input logic         trn_bfn_bst_we,
    input logic [  7:0] trn_bfn_bst_wrow,
    input logic         trn_drop,
    input logic         trn_empty,
    input logic [  4:0] trn_pending
);

  `include "akb_defs.vh"
  `include "akb_hash.vh"

  localparam int HALF = FTQ_DEPTH / 2;
  localparam int PC_W = AKB_PC_W;
  localparam int JOBS = 16;

  // ==========================================================================
  // Ring helpers
  // ==========================================================================

  function automatic logic [5:0] ring_base(input int hart);
    return (ctl_two_hart && hart == 1) ? 6'(HALF) : 6'd0;
  endfunction

  function automatic logic [5:0] ring_size();
    return ctl_two_hart ? 6'(HALF) : 6'(FTQ_DEPTH);
  endfunction

  function automatic logic [5:0] ring_add(input int hart, input logic [5:0] idx, input logic [3:0] step);
    logic [6:0] rel;
    rel = 7'(idx - ring_base(hart)) + 7'(step);
    if (rel >= 7'(ring_size())) rel = rel - 7'(ring_size());
    return ring_base(hart) + 6'(rel);
  endfunction

  function automatic logic [3:0] ring_dist(input logic [5:0] head, input logic [5:0] idx);
    if (idx >= head) return 4'(idx - head);
    return 4'(idx + ring_size() - head);
  endfunction

  function automatic logic in_ring(input int hart, input logic [5:0] idx);
    return (idx >= ring_base(hart)) && (7'(idx) < 7'(ring_base(hart)) + 7'(ring_size()));
  endfunction

  // ==========================================================================
  // Entries held per hart
  // ==========================================================================

  logic [PC_W-1:0] pc_q[FTQ_DEPTH];
  logic            blank_q[FTQ_DEPTH];
  logic [     3:0] off0_q[FTQ_DEPTH];
  logic            taken0_q[FTQ_DEPTH];
  logic [     6:0] slot1_q[FTQ_DEPTH];
  logic [     6:0] slot1_fix[FTQ_DEPTH];
  logic [     5:0] head_q[2];
  logic [     3:0] count_q[2];
  logic [     5:0] tail[2];
  logic [     1:0] queue_ok;
  logic [     1:0] head_ok;

  // Retire of each hart taken at the port and not yet seen by training
  logic [     1:0] port_rt;
  logic [     1:0] pend_q;
  logic [     5:0] pend_idx_q[2];
  logic [     1:0] pend_age_q[2];
  logic [     1:0] pend_now;
  logic [     5:0] pend_idx[2];
  logic [     1:0] pend_age[2];
  logic [     1:0] pend_hold;
  logic [     1:0] pend_flush;
  logic [     1:0] pend_served;

  for (genvar hart = 0; hart < 2; hart++) begin : g_queue
    logic [5:0] rd_idx;
    logic [3:0] rd_dist;
    logic [3:0] count_rd;
    logic       retire;
    logic       commit;

    assign tail[hart] = ring_add(hart, head_q[hart], count_q[hart]);
    assign rd_idx     = ftq_rd_idx_rd[hart*6+:6];
    assign rd_dist    = ring_dist(head_q[hart], rd_idx);
    assign retire     = ftq_rt_valid && ftq_rt_hart == hart;
    assign commit     = pipe_cmt_valid && pipe_cmt_hart == hart;

    // Half of the hart in the mode the FTQ has applied
    logic [6:0] half_size;

    assign half_size = ftq_mode ? 7'(HALF) : (hart == 0 ? 7'(FTQ_DEPTH) : 7'd0);

    // A partial redirect is applied before a retire of the same cycle. A
    // flush-all discards what is left after the retire, as the back end
    // retires a trapping block before it flushes. The commit comes last.
    always_comb begin
      count_rd = count_q[hart];
      if (ftq_rd_valid_rd[hart]) count_rd = ftq_rd_all_rd[hart] ? 4'd0 : rd_dist + 4'd1;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q[hart]  <= (hart == 1) ? 6'(HALF) : 6'd0;
        count_q[hart] <= 4'd0;
      end else begin
        if (retire) head_q[hart] <= ring_add(hart, head_q[hart], 4'd1);
        if (ftq_rd_valid_rd[hart] && ftq_rd_all_rd[hart]) count_q[hart] <= 4'(commit);
        else count_q[hart] <= count_rd - 4'(retire) + 4'(commit);
      end
    end

    assign queue_ok[hart] = (ftq_rd_all_rd[hart] && ftq_rd_valid_rd[hart] ? count_q[hart] : count_rd) != 4'd0;
    assign head_ok[hart] = ftq_rt_idx == head_q[hart];

    always @(posedge clk) begin
      if (CHECK_RETIRE && rst_n && (hart == 0 || ctl_two_hart)) begin
        ast_tail : assert property (ftq_tail_idx[hart*6+:6] == tail[hart]);
        ast_head : assert property (ftq_head_idx[hart*6+:6] == head_q[hart]);
        ast_rd_held : assert property (!(ftq_rd_valid_rd[hart] && !ftq_rd_all_rd[hart])
                                       || (in_ring(hart, rd_idx) && rd_dist < count_q[hart]));
        ast_rt_held : assert property (!retire || queue_ok[hart]);
        ast_rt_head : assert property (!retire || head_ok[hart]);
        ast_model_half : assert property (count_q[hart] <= 4'(ring_size()));
      end
      if (CHECK_RETIRE && rst_n) begin
        ast_half : assert property (ftq_count[hart*7+:7] <= half_size
                                    && ftq_free[hart*6+:6] == 6'(half_size - ftq_count[hart*7+:7]));
      end
    end
  end

  // Slot 1 as {valid, reach, taken, offset}, corrected by the redirects the
  // FTQ accepts in this cycle
  function automatic logic [6:0] fix_slot1(input logic [6:0] slot, input logic [3:0] off,
                                           input logic [2:0] btype, input logic taken);
    if (slot[6] && (slot[3:0] > off || (slot[3:0] == off && btype == AKB_RD_FLUSH))) return {slot[6], 2'b00, slot[3:0]};
    if (slot[6] && slot[3:0] == off) return {slot[6], slot[5], slot[5] && taken, slot[3:0]};
    return slot;
  endfunction

  for (genvar entry = 0; entry < FTQ_DEPTH; entry++) begin : g_fix
    always_comb begin
      slot1_fix[entry] = slot1_q[entry];
      for (int hart = 0; hart < 2; hart++)
        if (ftq_rd_valid_rd[hart] && !ftq_rd_all_rd[hart] && ftq_rd_idx_rd[hart*6+:6] == entry)
          slot1_fix[entry] = fix_slot1(slot1_q[entry], ftq_rd_off_rd[hart*4+:4], ftq_rd_type_rd[hart*3+:3],
                                       ftq_rd_taken_rd[hart]);
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < FTQ_DEPTH; entry++) slot1_q[entry] <= slot1_fix[entry];
    if (rst_n && pipe_cmt_valid) begin
      slot1_q[tail[pipe_cmt_hart]] <= {pipe_cmt_entry[AKB_CE_SLOT_LSB+AKB_CS_W+AKB_CS_VALID_BIT],
                                       pipe_cmt_entry[AKB_CE_SLOT_LSB+AKB_CS_W+AKB_CS_REACH_BIT],
                                       pipe_cmt_entry[AKB_CE_SLOT_LSB+AKB_CS_W+AKB_CS_TAKEN_BIT],
                                       pipe_cmt_entry[AKB_CE_SLOT_LSB+AKB_CS_W+AKB_CS_OFF_LSB+:4]};
      pc_q[tail[pipe_cmt_hart]]    <= pipe_cmt_entry[AKB_CE_PC_LSB+:PC_W];
      blank_q[tail[pipe_cmt_hart]] <= pipe_cmt_entry[AKB_CE_BLANK_BIT];
      off0_q[tail[pipe_cmt_hart]]  <= pipe_cmt_entry[AKB_CE_SLOT_LSB+AKB_CS_OFF_LSB+:4];
      taken0_q[tail[pipe_cmt_hart]] <= pipe_cmt_entry[AKB_CE_SLOT_LSB+AKB_CS_TAKEN_BIT];
    end
  end

  // Retired entry is the one committed
  logic [PC_W-1:0] rt_pc;
  logic            rt_blank;

  assign rt_pc    = pc_q[ftq_rt_idx];
  assign rt_blank = blank_q[ftq_rt_idx];

  always @(posedge clk) begin
    if (CHECK_RETIRE && rst_n && ftq_rt_valid) begin
      ast_rt_pc : assert property (ftq_rt_entry[AKB_CE_PC_LSB+:PC_W] == rt_pc);
      ast_rt_blank : assert property (ftq_rt_entry[AKB_CE_BLANK_BIT] == rt_blank);
    end
  end

  // ==========================================================================
  // Retire intake
  // ==========================================================================

  // A retire reaches training in the cycle after the port, one cycle after
  // the last redirect that names its entry in the same cycle, and at most
  // RT_SLACK cycles later when it meets another retire. Cycles in which the
  // other hart holds a retire are not counted, because held retires wait in
  // one queue. A flush-all of the hart is applied after it.
  localparam logic [1:0] RT_SLACK = 2'd2;

  logic            port_v_q;
  logic            port_hart_q;
  logic [     5:0] port_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_v_q    <= 1'b0;
      port_hart_q <= 1'b0;
      port_idx_q  <= '0;
    end else begin
      port_v_q    <= ret_valid_i;
      port_hart_q <= ret_hart_i;
      port_idx_q  <= ret_ftq_idx_i;
    end
  end

  for (genvar hart = 0; hart < 2; hart++) begin : g_pend
    assign port_rt[hart]     = port_v_q && port_hart_q == hart;
    assign pend_now[hart]    = pend_q[hart] || port_rt[hart];
    assign pend_idx[hart]    = port_rt[hart] ? port_idx_q : pend_idx_q[hart];
    assign pend_age[hart]    = port_rt[hart] ? 2'd0 : pend_age_q[hart];
    assign pend_hold[hart]   = ftq_rd_valid_rd[hart] && !ftq_rd_all_rd[hart]
                               && ftq_rd_idx_rd[hart*6+:6] == pend_idx[hart];
    assign pend_flush[hart]  = ftq_rd_valid_rd[hart] && ftq_rd_all_rd[hart];
    assign pend_served[hart] = pend_now[hart] && ftq_rt_valid && ftq_rt_hart == hart && ftq_rt_idx == pend_idx[hart];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pend_q[hart]     <= 1'b0;
        pend_idx_q[hart] <= '0;
        pend_age_q[hart] <= '0;
      end else begin
        pend_q[hart]     <= pend_now[hart] && !pend_served[hart] && !pend_flush[hart];
        pend_idx_q[hart] <= pend_idx[hart];
        pend_age_q[hart] <= (pend_hold[hart] || pend_age[hart] == 2'd3 || (pend_now[1-hart] && pend_hold[1-hart]))
                            ? pend_age[hart] : pend_age[hart] + 2'd1;
      end
    end

    always @(posedge clk) begin
      if (CHECK_RETIRE && rst_n) begin
        ast_rt_served : assert property (!(pend_now[hart] && !pend_hold[hart] && !pend_flush[hart]
                                           && pend_age[hart] >= RT_SLACK) || pend_served[hart]);
      end
    end
  end

  always @(posedge clk) begin
    if (CHECK_RETIRE && rst_n) ast_rt_source : assert property (!ftq_rt_valid || pend_served[ftq_rt_hart]);
  end

  // The back end retires the head of a hart that holds entries, and one
  // block of a hart at a time
  logic [1:0] rt_count_left;

  assign rt_count_left[0] = g_queue[0].count_rd != 4'd0;
  assign rt_count_left[1] = g_queue[1].count_rd != 4'd0;

  always @(posedge clk) begin
    if (rst_n && ret_valid_i) begin
      asm_rt_head : assume (ret_ftq_idx_i == head_q[ret_hart_i] && rt_count_left[ret_hart_i]);
      asm_rt_one : assume (!pend_q[ret_hart_i] && !port_rt[ret_hart_i]);
    end
  end

  // Retire outcomes of the entry as it stands after its redirects. Slot 0
  // keeps its prediction, because redirects fall behind it, so every retired
  // block that is not blank has a resolved conditional slot and creates a job.
  logic [6:0] port_slot1;
  logic       port_blank;
  logic       port_taken0;
  logic [1:0] port_out1;

  assign port_slot1  = slot1_fix[ret_ftq_idx_i];
  assign port_blank  = blank_q[ret_ftq_idx_i];
  assign port_taken0 = taken0_q[ret_ftq_idx_i];
  assign port_out1   = ret_outcome_i[3:2];

  always @(posedge clk) begin
    if (rst_n && ret_valid_i) begin
      if (port_blank) begin
        asm_rt_blank : assume (ret_outcome_i == 4'd0);
      end else begin
        asm_rt_slot0 : assume (ret_outcome_i[1:0] == (port_taken0 ? AKB_OUT_TAKEN : AKB_OUT_NOT_TAKEN));
        if (!port_slot1[6] || !port_slot1[5]) asm_rt_slot1_none : assume (port_out1 == AKB_OUT_UNREACHED);
        else if (port_slot1[4]) asm_rt_slot1_taken : assume (port_out1 == AKB_OUT_TAKEN);
        else asm_rt_slot1_not : assume (port_out1 == AKB_OUT_NOT_TAKEN || port_out1 == AKB_OUT_NOT_BRANCH);
      end
    end
  end

  // Redirects fall behind slot 0. A retire never meets a redirect of its
  // hart that names its entry, other than a flush-all (Interface, Retire).
  always @(posedge clk) begin
    if (rst_n) begin
      if (dec_valid_i && !blank_q[dec_ftq_idx_i]) asm_dec_after : assume (dec_offset_i > off0_q[dec_ftq_idx_i]);
      if (exe_valid_i && exe_type_i != AKB_RD_FLUSH_ALL && !blank_q[exe_ftq_idx_i])
        asm_exe_after : assume (exe_offset_i > off0_q[exe_ftq_idx_i]);
      if (ret_valid_i && dec_valid_i && dec_hart_i == ret_hart_i)
        asm_dec_rt : assume (dec_ftq_idx_i != ret_ftq_idx_i);
      if (ret_valid_i && exe_valid_i && exe_hart_i == ret_hart_i && exe_type_i != AKB_RD_FLUSH_ALL)
        asm_exe_rt : assume (exe_ftq_idx_i != ret_ftq_idx_i);
    end
  end

  // ==========================================================================
  // Training jobs
  // ==========================================================================

  // Every job has status work, so each commit writes the status row of its
  // block. The queue holds the rows of jobs not yet committed or dropped.
  logic [1:0] arrive_q;
  logic [7:0] arrive_row_q[2];
  logic [7:0] row_q[JOBS+1];
  logic [4:0] jobs_q;
  logic [4:0] jobs_cmt;
  logic [7:0] rt_row;
  logic       rt_held_ok;
  logic       rt_head_ok;
  logic       rt_pc_ok;
  logic       rt_blank_ok;
  logic [7:0] front_row;
  logic [4:0] pops;

  assign rt_held_ok  = queue_ok[ftq_rt_hart] && (ftq_rt_hart == 1'b0 || ctl_two_hart);
  assign rt_head_ok  = head_ok[ftq_rt_hart];
  assign rt_pc_ok    = ftq_rt_entry[AKB_CE_PC_LSB+:PC_W] == rt_pc;
  assign rt_blank_ok = ftq_rt_entry[AKB_CE_BLANK_BIT] == rt_blank;
  assign rt_row   = akb_bst_row(ftq_rt_entry[AKB_CE_PC_LSB+:PC_W], 32'd0, ftq_rt_hart);
  assign jobs_cmt  = jobs_q - 5'(trn_commit_valid && jobs_q != 5'd0);
  assign pops      = 5'(jobs_q - jobs_cmt) + 5'(arrive_q[1] && trn_drop && jobs_cmt != 5'd0);
  assign front_row = row_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_q <= 2'b00;
      jobs_q   <= 5'd0;
    end else begin
      arrive_q <= {arrive_q[0], ftq_rt_valid && !ftq_rt_entry[AKB_CE_BLANK_BIT]};
      jobs_q   <= jobs_cmt + 5'(arrive_q[1] && !(trn_drop && jobs_cmt == 5'd0))
                - 5'(arrive_q[1] && trn_drop && jobs_cmt != 5'd0);
    end
  end

  // A job that arrived is in the buffer in the next cycle
  logic entered_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) entered_q <= 1'b0;
    else entered_q <= arrive_q[1];
  end

  // Commit takes the oldest, and a drop the oldest left after it or the
  // arriving job
  always_ff @(posedge clk) begin
    arrive_row_q[0] <= rt_row;
    arrive_row_q[1] <= arrive_row_q[0];
    for (int slot = 0; slot <= JOBS; slot++) begin
      if (5'(slot) + pops < jobs_q) row_q[slot] <= row_q[5'(slot)+pops];
      else if (arrive_q[1] && 5'(slot) + pops == jobs_q) row_q[slot] <= arrive_row_q[1];
    end
  end

  always @(posedge clk) begin
    if (CHECK_JOBS && rst_n) begin
      ast_job_commit : assert property (!trn_commit_valid || jobs_q != 5'd0);
      ast_job_row : assert property (!trn_commit_valid || (trn_bfn_bst_we && trn_bfn_bst_wrow == front_row));
      ast_job_drop : assert property (!trn_drop || arrive_q[1]);
      ast_job_room : assert property (jobs_q <= 5'(JOBS));
      ast_job_enter : assert property (!entered_q || !trn_empty);
      ast_job_kept : assert property (trn_pending == jobs_q);
    end
    if (rst_n) begin
      cov_commit : cover property (trn_commit_valid);
      cov_fix : cover property (ret_valid_i && ftq_rd_valid_rd[ret_hart_i] && !ftq_rd_all_rd[ret_hart_i]
                                && ftq_rd_idx_rd[ret_hart_i*6+:6] == ret_ftq_idx_i);
      cov_flush : cover property (|(pend_served & pend_flush));
    end
  end

endmodule
