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
    input logic [  1:0] ret_valid_i,
    input logic         ret_hart_i,
    input logic [ 11:0] ret_ftq_idx_i,
    input logic [  7:0] ret_outcome_i,
    input logic [  1:0] pipe_cmt_valid,
    input logic         pipe_cmt_hart,
    input logic [  3:0] pipe_cmt_role,
    input logic [683:0] pipe_cmt_entry,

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
    input logic [  1:0] ftq_bdisc_rd,
    input logic [  1:0] ftq_rt_valid,
    input logic         ftq_rt_hart,
    input logic [ 11:0] ftq_rt_idx,
    input logic [  3:0] ftq_rt_role,
    input logic [683:0] ftq_rt_entry,

    // Training
    input logic         trn_commit_valid,
    input logic [  1:0] trn_bfn_bst_we,
    input logic [ 15:0] trn_bfn_bst_wrow,
    input logic         trn_drop,
    input logic         trn_empty,
    input logic [  4:0] trn_pending
);

  `include "akb_defs.vh"
  `include "akb_hash.vh"

  localparam int HALF = FTQ_DEPTH / 2;
  localparam int PC_W = AKB_PC_W;
  localparam int CE_W = AKB_CE_W;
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
  logic [     1:0] role_q[FTQ_DEPTH];
  logic [     1:0] role_fix[FTQ_DEPTH];
  logic [     5:0] head_q[2];
  logic [     3:0] count_q[2];
  logic [     5:0] tail[2];
  logic [     3:0] count_rd[2];
  logic [     1:0] rt_n[2];
  logic [     1:0] cmt_n[2];
  logic [     1:0] queue_ok;

  // Retire transfer at the port, processed in the next cycle
  logic [     1:0] port_v_q;
  logic            port_hart_q;
  logic [    11:0] port_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_v_q    <= 2'b00;
      port_hart_q <= 1'b0;
      port_idx_q  <= '0;
    end else begin
      port_v_q    <= ret_valid_i;
      port_hart_q <= ret_hart_i;
      port_idx_q  <= ret_ftq_idx_i;
    end
  end

  for (genvar hart = 0; hart < 2; hart++) begin : g_queue
    logic [5:0] rd_idx;
    logic [3:0] rd_dist;
    logic       commit;
    logic [5:0] oldest;
    logic       bdisc;

    assign tail[hart] = ring_add(hart, head_q[hart], count_q[hart]);
    assign rd_idx     = ftq_rd_idx_rd[hart*6+:6];
    assign rd_dist    = ring_dist(head_q[hart], rd_idx);
    assign rt_n[hart] = (ftq_rt_hart == hart) ? 2'(ftq_rt_valid[0]) + 2'(ftq_rt_valid[1]) : 2'd0;
    assign commit     = pipe_cmt_valid[0] && pipe_cmt_hart == hart;
    assign cmt_n[hart] = commit ? 2'(pipe_cmt_valid[0]) + 2'(pipe_cmt_valid[1]) : 2'd0;

    // Half of the hart in the mode the FTQ has applied
    logic [6:0] half_size;

    assign half_size = ftq_mode ? 7'(HALF) : (hart == 0 ? 7'(FTQ_DEPTH) : 7'd0);

    // A partial redirect is applied before a retire of the same cycle. A
    // flush-all discards what is left after the retire, as the back end
    // retires a trapping block before it flushes. The commit comes last.
    always_comb begin
      count_rd[hart] = count_q[hart];
      if (ftq_rd_valid_rd[hart]) count_rd[hart] = ftq_rd_all_rd[hart] ? 4'd0 : rd_dist + 4'd1;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q[hart]  <= (hart == 1) ? 6'(HALF) : 6'd0;
        count_q[hart] <= 4'd0;
      end else begin
        head_q[hart] <= ring_add(hart, head_q[hart], 4'(rt_n[hart]));
        if (ftq_rd_valid_rd[hart] && ftq_rd_all_rd[hart]) count_q[hart] <= 4'(cmt_n[hart]);
        else count_q[hart] <= count_rd[hart] - 4'(rt_n[hart]) + 4'(cmt_n[hart]);
      end
    end

    // A flush-all discards a SECOND whose FIRST has retired alone
    assign oldest = ring_add(hart, head_q[hart], 4'(rt_n[hart]));
    assign bdisc  = ftq_rd_valid_rd[hart] && ftq_rd_all_rd[hart] && count_q[hart] > 4'(rt_n[hart])
                    && role_q[oldest] == AKB_ROLE_SECOND;

    assign queue_ok[hart] = !(hart == 0 || ctl_two_hart)
                            || (ftq_tail_idx[hart*6+:6] == tail[hart] && ftq_head_idx[hart*6+:6] == head_q[hart]
                                && (!(ftq_rd_valid_rd[hart] && !ftq_rd_all_rd[hart])
                                    || (in_ring(hart, rd_idx) && rd_dist < count_q[hart]))
                                && 4'(rt_n[hart]) <= count_q[hart] && count_q[hart] <= 4'(ring_size())
                                && ftq_bdisc_rd[hart] == bdisc);

    always @(posedge clk) begin
      if (CHECK_RETIRE && rst_n && (hart == 0 || ctl_two_hart)) begin
        ast_tail : assert property (ftq_tail_idx[hart*6+:6] == tail[hart]);
        ast_head : assert property (ftq_head_idx[hart*6+:6] == head_q[hart]);
        ast_rd_held : assert property (!(ftq_rd_valid_rd[hart] && !ftq_rd_all_rd[hart])
                                       || (in_ring(hart, rd_idx) && rd_dist < count_q[hart]));
        ast_rt_held : assert property (4'(rt_n[hart]) <= count_q[hart]);
        ast_model_half : assert property (count_q[hart] <= 4'(ring_size()));
        ast_bdisc : assert property (ftq_bdisc_rd[hart] == bdisc);
      end
      if (CHECK_RETIRE && rst_n) begin
        ast_half : assert property (ftq_count[hart*7+:7] <= half_size
                                    && ftq_free[hart*6+:6] == 6'(half_size - ftq_count[hart*7+:7]));
      end
    end
  end

  // Slot 1 as {valid, reach, taken, offset}, corrected by the redirects the
  // FTQ accepts in this cycle. A redirect at a FIRST discards its SECOND.
  function automatic logic [6:0] fix_slot1(input logic [6:0] slot, input logic [3:0] off,
                                           input logic [2:0] btype, input logic taken);
    if (slot[6] && (slot[3:0] > off || (slot[3:0] == off && btype == AKB_RD_FLUSH))) return {slot[6], 2'b00, slot[3:0]};
    if (slot[6] && slot[3:0] == off) return {slot[6], slot[5], slot[5] && taken, slot[3:0]};
    return slot;
  endfunction

  for (genvar entry = 0; entry < FTQ_DEPTH; entry++) begin : g_fix
    always_comb begin
      slot1_fix[entry] = slot1_q[entry];
      role_fix[entry]  = role_q[entry];
      for (int hart = 0; hart < 2; hart++)
        if (ftq_rd_valid_rd[hart] && !ftq_rd_all_rd[hart] && ftq_rd_idx_rd[hart*6+:6] == entry) begin
          slot1_fix[entry] = fix_slot1(slot1_q[entry], ftq_rd_off_rd[hart*4+:4], ftq_rd_type_rd[hart*3+:3],
                                       ftq_rd_taken_rd[hart]);
          if (role_q[entry] == AKB_ROLE_FIRST) role_fix[entry] = AKB_ROLE_ALONE;
        end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < FTQ_DEPTH; entry++) begin
      slot1_q[entry] <= slot1_fix[entry];
      role_q[entry]  <= role_fix[entry];
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (rst_n && pipe_cmt_valid[lane]) begin
        slot1_q[ring_add(pipe_cmt_hart, tail[pipe_cmt_hart], 4'(lane))] <=
            {pipe_cmt_entry[lane*CE_W+AKB_CE_SLOT_LSB+AKB_CS_W+AKB_CS_VALID_BIT],
             pipe_cmt_entry[lane*CE_W+AKB_CE_SLOT_LSB+AKB_CS_W+AKB_CS_REACH_BIT],
             pipe_cmt_entry[lane*CE_W+AKB_CE_SLOT_LSB+AKB_CS_W+AKB_CS_TAKEN_BIT],
             pipe_cmt_entry[lane*CE_W+AKB_CE_SLOT_LSB+AKB_CS_W+AKB_CS_OFF_LSB+:4]};
        role_q[ring_add(pipe_cmt_hart, tail[pipe_cmt_hart], 4'(lane))]   <= pipe_cmt_role[lane*2+:2];
        pc_q[ring_add(pipe_cmt_hart, tail[pipe_cmt_hart], 4'(lane))]     <= pipe_cmt_entry[lane*CE_W+AKB_CE_PC_LSB+:PC_W];
        blank_q[ring_add(pipe_cmt_hart, tail[pipe_cmt_hart], 4'(lane))]  <= pipe_cmt_entry[lane*CE_W+AKB_CE_BLANK_BIT];
        off0_q[ring_add(pipe_cmt_hart, tail[pipe_cmt_hart], 4'(lane))]   <= pipe_cmt_entry[lane*CE_W+AKB_CE_SLOT_LSB+AKB_CS_OFF_LSB+:4];
        taken0_q[ring_add(pipe_cmt_hart, tail[pipe_cmt_hart], 4'(lane))] <= pipe_cmt_entry[lane*CE_W+AKB_CE_SLOT_LSB+AKB_CS_TAKEN_BIT];
      end
    end
  end

  // ==========================================================================
  // Retire intake
  // ==========================================================================

  // A retire transfer reaches training in the cycle after the port, lane 0
  // at the head and lane 1 at the entry after it, with the entries' own PC,
  // blank bit and role.
  logic [1:0] exp_rt;
  logic [5:0] exp_idx[2];
  logic [1:0] rt_ok;

  assign exp_idx[0] = head_q[port_hart_q];
  assign exp_idx[1] = ring_add(port_hart_q, head_q[port_hart_q], 4'd1);
  assign exp_rt     = port_v_q;

  for (genvar lane = 0; lane < 2; lane++) begin : g_rt
    logic [PC_W-1:0] pc;
    logic            blank;
    logic [     1:0] role;

    assign pc    = pc_q[exp_idx[lane]];
    assign blank = blank_q[exp_idx[lane]];
    assign role  = role_q[exp_idx[lane]];

    assign rt_ok[lane] = ftq_rt_valid[lane] == exp_rt[lane]
                         && (!exp_rt[lane] || (ftq_rt_hart == port_hart_q && ftq_rt_idx[lane*6+:6] == exp_idx[lane]
                                               && ftq_rt_entry[lane*CE_W+AKB_CE_PC_LSB+:PC_W] == pc
                                               && ftq_rt_entry[lane*CE_W+AKB_CE_BLANK_BIT] == blank
                                               && ftq_rt_role[lane*2+:2] == role));

    always @(posedge clk) begin
      if (CHECK_RETIRE && rst_n) begin
        ast_rt_lane : assert property (ftq_rt_valid[lane] == exp_rt[lane]);
        if (exp_rt[lane]) begin
          ast_rt_hart : assert property (ftq_rt_hart == port_hart_q);
          ast_rt_idx : assert property (ftq_rt_idx[lane*6+:6] == exp_idx[lane]);
          ast_rt_pc : assert property (ftq_rt_entry[lane*CE_W+AKB_CE_PC_LSB+:PC_W] == pc);
          ast_rt_blank : assert property (ftq_rt_entry[lane*CE_W+AKB_CE_BLANK_BIT] == blank);
          ast_rt_role : assert property (ftq_rt_role[lane*2+:2] == role);
        end
      end
    end
  end

  // The back end retires the head of a hart that holds entries, the entry
  // after it only as the SECOND of a FIRST head, and one transfer of a hart
  // at a time. Roles and occupancy are taken after this cycle's redirects.
  logic [5:0] port_head;
  logic [3:0] port_left;
  logic [1:0] port_role;

  assign port_head = head_q[ret_hart_i];
  assign port_left = count_rd[ret_hart_i];
  assign port_role = role_fix[port_head];

  always @(posedge clk) begin
    if (rst_n && ret_valid_i[0]) begin
      asm_rt_head : assume (ret_ftq_idx_i[5:0] == port_head && port_left != 4'd0);
      asm_rt_one : assume (!(port_v_q[0] && port_hart_q == ret_hart_i));
      if (ret_valid_i[1]) begin
        asm_rt_pair : assume (port_role == AKB_ROLE_FIRST && port_left >= 4'd2);
        asm_rt_next : assume (ret_ftq_idx_i[11:6] == ring_add(ret_hart_i, port_head, 4'd1));
      end
    end
  end

  // Retire outcomes of the entries as they stand after their redirects.
  // Slot 0 keeps its prediction, because redirects fall behind it, so every
  // retired block that is not blank has a resolved conditional slot and
  // status work.
  for (genvar lane = 0; lane < 2; lane++) begin : g_outcome
    logic [5:0] idx;
    logic [6:0] slot1;
    logic [1:0] out1;

    assign idx   = ret_ftq_idx_i[lane*6+:6];
    assign slot1 = slot1_fix[idx];
    assign out1  = ret_outcome_i[lane*4+2+:2];

    always @(posedge clk) begin
      if (rst_n && ret_valid_i[lane]) begin
        if (blank_q[idx]) begin
          asm_rt_blank : assume (ret_outcome_i[lane*4+:4] == 4'd0);
        end else begin
          asm_rt_slot0 : assume (ret_outcome_i[lane*4+:2] == (taken0_q[idx] ? AKB_OUT_TAKEN : AKB_OUT_NOT_TAKEN));
          if (!slot1[6] || !slot1[5]) asm_rt_slot1_none : assume (out1 == AKB_OUT_UNREACHED);
          else if (slot1[4]) asm_rt_slot1_taken : assume (out1 == AKB_OUT_TAKEN);
          else asm_rt_slot1_not : assume (out1 == AKB_OUT_NOT_TAKEN || out1 == AKB_OUT_NOT_BRANCH);
        end
      end
    end
  end

  // Redirects fall behind slot 0. A retire never meets a redirect of its
  // hart that names one of its entries, other than a flush-all
  // (Arkabutla-BPU Interface, Retire).
  always @(posedge clk) begin
    if (rst_n) begin
      if (dec_valid_i && !blank_q[dec_ftq_idx_i]) asm_dec_after : assume (dec_offset_i > off0_q[dec_ftq_idx_i]);
      if (exe_valid_i && exe_type_i != AKB_RD_FLUSH_ALL && !blank_q[exe_ftq_idx_i])
        asm_exe_after : assume (exe_offset_i > off0_q[exe_ftq_idx_i]);
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_rd_rt
    always @(posedge clk) begin
      if (rst_n && ret_valid_i[lane]) begin
        if (dec_valid_i && dec_hart_i == ret_hart_i)
          asm_dec_rt : assume (dec_ftq_idx_i != ret_ftq_idx_i[lane*6+:6]);
        if (exe_valid_i && exe_hart_i == ret_hart_i && exe_type_i != AKB_RD_FLUSH_ALL)
          asm_exe_rt : assume (exe_ftq_idx_i != ret_ftq_idx_i[lane*6+:6]);
      end
    end
  end

  // ==========================================================================
  // Training jobs
  // ==========================================================================

  // Job of a retire transfer: an ALONE block, a pair, a FIRST whose SECOND is
  // discarded in the same cycle, or a SECOND that joins its held FIRST. A
  // FIRST retired alone is held. A held part whose SECOND is discarded forms
  // its job at once, hart 0 first. A retire job that finds the cycle taken
  // by a part, or the skid register full, waits there and is created in the
  // next cycle without a part's job.
  typedef struct packed {
    logic [1:0] lanes;
    logic [7:0] row_b;
    logic [7:0] row_a;
  } job_t;

  logic [1:0] held_q;
  logic [7:0] held_row_q[2];
  logic [1:0] orphan_q;
  logic [1:0] orphan;
  logic [1:0] role0;
  logic       take;
  logic [7:0] row0;
  logic [7:0] row1;
  logic       rt_job;
  logic       rt_hold;
  logic       orphan_job;
  logic       orphan_hart;
  logic       skid_q;
  job_t       skid_job_q;
  logic       skid_job;
  logic       skid_load;
  logic       create;
  job_t       rt_new;
  job_t       job;

  assign role0 = ftq_rt_role[1:0];
  assign take  = ftq_rt_valid[0] && !ftq_rt_entry[AKB_CE_BLANK_BIT];
  assign row0  = akb_bst_row(ftq_rt_entry[AKB_CE_PC_LSB+:PC_W], 32'd0, ftq_rt_hart);
  assign row1  = akb_bst_row(ftq_rt_entry[CE_W+AKB_CE_PC_LSB+:PC_W], 32'd0, ftq_rt_hart);

  assign rt_hold = take && role0 == AKB_ROLE_FIRST && !ftq_rt_valid[1] && !ftq_bdisc_rd[ftq_rt_hart];
  assign rt_job  = take && !rt_hold && (role0 != AKB_ROLE_SECOND || held_q[ftq_rt_hart]);

  assign orphan      = orphan_q | (ftq_bdisc_rd & held_q);
  assign orphan_hart = !orphan[0];
  assign orphan_job  = |orphan;
  assign skid_job    = skid_q && !orphan_job;
  assign skid_load   = rt_job && (orphan_job || skid_q);
  assign create      = orphan_job || skid_job || rt_job;

  always_comb begin
    rt_new = '0;
    if (role0 == AKB_ROLE_SECOND) begin
      rt_new.lanes = 2'b11;
      rt_new.row_a = held_row_q[ftq_rt_hart];
      rt_new.row_b = row0;
    end else begin
      rt_new.lanes = {ftq_rt_valid[1], 1'b1};
      rt_new.row_a = row0;
      rt_new.row_b = ftq_rt_valid[1] ? row1 : 8'd0;
    end
  end

  always_comb begin
    job = '0;
    if (orphan_job) begin
      job.lanes = 2'b01;
      job.row_a = held_row_q[orphan_hart];
    end else if (skid_job) begin
      job = skid_job_q;
    end else if (rt_job) begin
      job = rt_new;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) skid_q <= 1'b0;
    else skid_q <= skid_load || (skid_q && orphan_job);
  end

  always_ff @(posedge clk) begin
    if (skid_load) skid_job_q <= rt_new;
  end

  for (genvar hart = 0; hart < 2; hart++) begin : g_held
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q[hart]   <= 1'b0;
        orphan_q[hart] <= 1'b0;
      end else begin
        if (rt_hold && ftq_rt_hart == hart) held_q[hart] <= 1'b1;
        else if (ftq_bdisc_rd[hart] || (rt_job && role0 == AKB_ROLE_SECOND && ftq_rt_hart == hart))
          held_q[hart] <= 1'b0;
        orphan_q[hart] <= orphan[hart] && !(orphan_job && orphan_hart == hart);
      end
    end

    always_ff @(posedge clk) begin
      if (rt_hold && ftq_rt_hart == hart) held_row_q[hart] <= row0;
    end
  end

  // A part whose SECOND is discarded waits at most one cycle, and a retire
  // waits in the skid register at most one cycle and is never lost
  always @(posedge clk) begin
    if (CHECK_JOBS && rst_n) begin
      ast_orphan_wait : assert property (orphan_q != 2'b11 && !orphan_q[0]);
      ast_skid_once : assert property (!(skid_q && orphan_job));
    end
  end

  // A held part keeps the training unit busy
  always @(posedge clk) begin
    if (CHECK_JOBS && rst_n) ast_held_busy : assert property (!(|held_q || |orphan_q || skid_q) || !trn_empty);
  end

  // The queue holds the jobs not yet committed or dropped. Every lane of a
  // job has status work, so each commit writes the status row of each of its
  // blocks.
  logic [1:0] arrive_q;
  job_t       arrive_job_q[2];
  job_t       job_q[JOBS+1];
  logic [4:0] jobs_q;
  logic [4:0] jobs_cmt;
  job_t       front;
  logic [4:0] pops;

  assign jobs_cmt = jobs_q - 5'(trn_commit_valid && jobs_q != 5'd0);
  assign pops     = 5'(jobs_q - jobs_cmt) + 5'(arrive_q[1] && trn_drop && jobs_cmt != 5'd0);
  assign front    = job_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_q <= 2'b00;
      jobs_q   <= 5'd0;
    end else begin
      arrive_q <= {arrive_q[0], create};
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
    arrive_job_q[0] <= job;
    arrive_job_q[1] <= arrive_job_q[0];
    for (int slot = 0; slot <= JOBS; slot++) begin
      if (5'(slot) + pops < jobs_q) job_q[slot] <= job_q[5'(slot)+pops];
      else if (arrive_q[1] && 5'(slot) + pops == jobs_q) job_q[slot] <= arrive_job_q[1];
    end
  end

  always @(posedge clk) begin
    if (CHECK_JOBS && rst_n) begin
      ast_job_commit : assert property (!trn_commit_valid || jobs_q != 5'd0);
      ast_job_lanes : assert property (!trn_commit_valid || trn_bfn_bst_we == front.lanes);
      ast_job_row_a : assert property (!trn_commit_valid || trn_bfn_bst_wrow[7:0] == front.row_a);
      ast_job_row_b : assert property (!trn_commit_valid || !front.lanes[1] || trn_bfn_bst_wrow[15:8] == front.row_b);
      ast_job_drop : assert property (!trn_drop || arrive_q[1]);
      ast_job_room : assert property (jobs_q <= 5'(JOBS));
      ast_job_enter : assert property (!entered_q || !trn_empty);
      ast_job_kept : assert property (trn_pending == jobs_q);
    end
    if (rst_n) begin
      cov_commit : cover property (trn_commit_valid);
      cov_pair : cover property (trn_commit_valid && front.lanes == 2'b11);
      cov_split : cover property (rt_job && role0 == AKB_ROLE_SECOND);
      cov_fix : cover property (ret_valid_i[0] && ftq_rd_valid_rd[ret_hart_i] && !ftq_rd_all_rd[ret_hart_i]
                                && ftq_rd_idx_rd[ret_hart_i*6+:6] == ret_ftq_idx_i[5:0]);
      cov_flush : cover property (ftq_rt_valid[0] && ftq_rd_valid_rd[ftq_rt_hart] && ftq_rd_all_rd[ftq_rt_hart]);
    end
  end

endmodule
