// =============================================================================
// akb_fv_repair_prop.sv
// Committed-path histories and return stack after repair
// =============================================================================

module akb_fv_repair_prop #(
    parameter int FTQ_DEPTH     = 4,
    parameter int RS_DEPTH      = 4,
    parameter int SNAP_INTERVAL = 2,
    parameter int RAS_DEPTH     = 4,
    parameter int WATCH_LOOP    = 37,
    parameter bit [3:0] CHECK_MASK = 4'b1111
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             ctl_two_hart,

    // Pipeline, lane l at field l
    input logic [                      1:0] p1_valid,
    input logic [                      1:0] p1_live,
    input logic                             p1_hart,
    input logic                             p1_blank,
    input logic [                     93:0] p1_pc,
    input logic [                      7:0] p1_off1,
    input logic [                      5:0] p1_type1,
    input logic [                      1:0] p1_cmp1,
    input logic [                      1:0] p1_reach1,
    input logic [                      1:0] p1_taken1,
    input logic [                      1:0] valid_p2,
    input logic                             hart_p2,
    input logic [                      1:0] valid_p3,
    input logic                             hart_p3,
    input logic                             override_p3,
    input logic [                    683:0] entry_p3,
    input logic [                      1:0] cmt_valid,
    input logic [                     11:0] cmt_idx,

    // FTQ
    input logic [                     11:0] env_head,
    input logic [                      7:0] env_count,
    input logic [          FTQ_DEPTH*342-1:0] records,
    input logic [                      1:0] rd_valid,
    input logic [                      1:0] rd_all,
    input logic [                     11:0] rd_idx,
    input logic [                    341:0] rd_fixed0,
    input logic [                    341:0] rd_fixed1,
    input logic [                      3:0] rd_ras_op,
    input logic [                     93:0] rd_ras_push,
    input logic [                      1:0] rt_valid,
    input logic                             rt_hart,
    input logic [                      7:0] rt_outcome,
    input logic [                    683:0] rt_entry,

    // Observed state
    input logic [                      1:0] hist_repairing,
    input logic [   2*(48+RS_DEPTH*22)-1:0] hist_spec_q,
    input logic [   2*(48+RS_DEPTH*22)-1:0] hist_final_q,
    input logic [   2*(48+RS_DEPTH*22)-1:0] hist_rep_q,
    input logic [                   1279:0] hist_final_cnt_q,
    input logic [                   1279:0] hist_rep_cnt_q,
    input logic [                      9:0] ras_ptr_q,
    input logic [         2*RAS_DEPTH*47-1:0] ras_stack_q
);

  `include "akb_defs.vh"
  `include "akb_hash.vh"
  `include "akb_fv_model.svh"

  localparam int HALF    = FTQ_DEPTH / 2;
  localparam int CNT_W   = AKB_LOOP_CNT_W;
  localparam int STACK_W = RAS_DEPTH * PC_W;
  localparam logic [5:0] WATCH = 6'(WATCH_LOOP);
  localparam logic [5:0] GROUP_MASK = ~6'(SNAP_INTERVAL - 1);

  typedef struct packed {
    logic        known;
    logic [ 4:0] ptr;
    logic [46:0] top;
  } ckpt_t;

  function automatic logic [5:0] ring_next(input int hart, input logic [5:0] idx);
    logic [5:0] base;
    logic [5:0] size;
    base = (ctl_two_hart && hart == 1) ? 6'(HALF) : 6'd0;
    size = ctl_two_hart ? 6'(HALF) : 6'(FTQ_DEPTH);
    return (idx + 6'd1 == base + size) ? base : idx + 6'd1;
  endfunction

  // ==========================================================================
  // Return stack by the rule of the specification
  // ==========================================================================

  logic [4:0]           model_ptr_q[2];
  logic [PC_W-1:0]      model_stack_q[2][RAS_DEPTH];
  logic [RAS_DEPTH-1:0] model_written_q[2];
  ckpt_t           ckpt_p1[2];
  ckpt_t           ckpt_p2_q[2];
  ckpt_t           ckpt_p3_q[2];
  ckpt_t           ckpt_rec_q[FTQ_DEPTH];
  logic [1:0]      p1_op[2];
  logic [PC_W-1:0] p1_push[2];

  // P1 operation of each block from its slot 1
  for (genvar lane = 0; lane < 2; lane++) begin : g_p1_op
    always_comb begin
      p1_op[lane]   = RAS_NONE;
      p1_push[lane] = ret_addr(p1_pc[lane*47+:47], p1_off1[lane*4+:4], p1_cmp1[lane]);
      if (p1_valid[lane] && !p1_blank && p1_reach1[lane] && p1_taken1[lane]) begin
        if (p1_type1[lane*3+:3] == AKB_BR_CALL || p1_type1[lane*3+:3] == AKB_BR_ICALL) p1_op[lane] = RAS_PUSH;
        if (p1_type1[lane*3+:3] == AKB_BR_RET) p1_op[lane] = RAS_POP;
      end
    end
  end

  // A's checkpoint is the stack before the pair and B's the stack after A's
  // P1 operation, whether or not a kill stops that operation. A checkpoint
  // of an entry never written since reset restores no value.
  always_comb begin
    logic [4:0] ptr;
    ptr = model_ptr_q[p1_hart];
    ckpt_p1[0].known = model_written_q[p1_hart][ptr];
    ckpt_p1[0].ptr   = ptr;
    ckpt_p1[0].top   = model_stack_q[p1_hart][ptr];
    ckpt_p1[1]       = ckpt_p1[0];
    if (p1_op[0] == RAS_PUSH) begin
      ckpt_p1[1].known = 1'b1;
      ckpt_p1[1].ptr   = ras_inc(ptr);
      ckpt_p1[1].top   = p1_push[0];
    end else if (p1_op[0] == RAS_POP) begin
      ckpt_p1[1].known = model_written_q[p1_hart][ras_dec(ptr)];
      ckpt_p1[1].ptr   = ras_dec(ptr);
      ckpt_p1[1].top   = model_stack_q[p1_hart][ras_dec(ptr)];
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++)
      if (cmt_valid[lane]) ckpt_rec_q[cmt_idx[lane*6+:6]] <= ckpt_p3_q[lane];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ckpt_p2_q <= '{default: '0};
      ckpt_p3_q <= '{default: '0};
    end else begin
      ckpt_p2_q <= ckpt_p1;
      ckpt_p3_q <= ckpt_p2_q;
    end
  end

  for (genvar hart = 0; hart < 2; hart++) begin : g_ras
    logic            restore;
    ckpt_t           ckpt;
    logic [1:0]      op;
    logic [PC_W-1:0] push;
    logic [1:0]      op_b;
    logic [4:0]      ptr;
    logic [4:0]      ptr_b;
    logic [1:0]      retired;
    logic [5:0]      head;
    logic [3:0]      count;
    logic [5:0]      oldest;
    logic            last;

    // Oldest entry left after a retire in the same cycle
    assign retired = (rt_hart == hart) ? 2'(rt_valid[0]) + 2'(rt_valid[1]) : 2'd0;
    assign head    = env_head[hart*6+:6];
    assign count   = env_count[hart*4+:4] - 4'(retired);
    assign oldest  = (retired == 2'd2) ? ring_next(hart, ring_next(hart, head))
                   : (retired == 2'd1) ? ring_next(hart, head) : head;

    // A P3 override restores the checkpoint of the last committed block
    assign last = cmt_valid[1];

    always_comb begin
      restore = 1'b0;
      ckpt    = '0;
      op      = RAS_NONE;
      push    = '0;
      op_b    = RAS_NONE;
      if (rd_valid[hart]) begin
        if (!rd_all[hart]) begin
          restore = 1'b1;
          ckpt    = ckpt_rec_q[rd_idx[hart*6+:6]];
        end else if (count != 4'd0) begin
          restore = 1'b1;
          ckpt    = ckpt_rec_q[oldest];
        end else if (valid_p3[0] && hart_p3 == hart) begin
          restore = 1'b1;
          ckpt    = ckpt_p3_q[0];
        end else if (valid_p2[0] && hart_p2 == hart) begin
          restore = 1'b1;
          ckpt    = ckpt_p2_q[0];
        end
        op   = rd_ras_op[hart*2+:2];
        push = rd_ras_push[hart*47+:47];
      end else if (override_p3 && hart_p3 == hart) begin
        restore = 1'b1;
        ckpt    = ckpt_p3_q[last];
        op      = ce_ras_op(entry_p3[last*CE_W+:CE_W]);
        push    = ce_ras_push(entry_p3[last*CE_W+:CE_W]);
      end else if (p1_hart == hart) begin
        if (p1_live[0]) op = p1_op[0];
        if (p1_live[1]) op_b = p1_op[1];
        push = p1_push[0];
      end
      ptr   = restore ? ckpt.ptr : model_ptr_q[hart];
      ptr_b = ras_ptr_op(ptr, op);
    end

    // Entries not written since reset hold no value of the specification
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        model_ptr_q[hart]     <= '0;
        model_written_q[hart] <= '0;
      end else begin
        model_ptr_q[hart] <= ras_ptr_op(ptr_b, op_b);
        if (restore) model_written_q[hart][ckpt.ptr] <= ckpt.known;
        if (op == RAS_PUSH) model_written_q[hart][ras_inc(ptr)] <= 1'b1;
        if (op_b == RAS_PUSH) model_written_q[hart][ras_inc(ptr_b)] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n) begin
        if (restore) model_stack_q[hart][ckpt.ptr] <= ckpt.top;
        if (op == RAS_PUSH) model_stack_q[hart][ras_inc(ptr)] <= push;
        if (op_b == RAS_PUSH) model_stack_q[hart][ras_inc(ptr_b)] <= p1_push[1];
      end
    end
  end

  // ==========================================================================
  // Committed-path histories
  // ==========================================================================

  logic [HST_W-1:0] final_q[2];
  logic [HST_W-1:0] rep_q[2];
  logic [CNT_W-1:0] final_cnt_q[2];
  logic [CNT_W-1:0] rep_cnt_q[2];
  logic [      4:0] cmt_ptr_q[2];
  logic [HST_W-1:0] pre_hist_q[FTQ_DEPTH];
  logic [CNT_W-1:0] pre_cnt_q[FTQ_DEPTH];
  logic [      4:0] pre_ptr_q[FTQ_DEPTH];

  logic [      1:0] pend_q;
  logic [      1:0] last_q;
  logic [HST_W-1:0] exp_hist_q[2];
  logic [CNT_W-1:0] exp_cnt_q[2];
  logic [      4:0] exp_ptr_q[2];

  function automatic logic [CE_W-1:0] record(input logic [5:0] idx);
    return records[idx*CE_W+:CE_W];
  endfunction

  function automatic logic [3:0] ring_dist(input int hart, input logic [5:0] head, input logic [5:0] idx);
    logic [5:0] size;
    size = ctl_two_hart ? 6'(HALF) : 6'(FTQ_DEPTH);
    if (idx >= head) return 4'(idx - head);
    return 4'(idx + size - head);
  endfunction


  for (genvar hart = 0; hart < 2; hart++) begin : g_hist
    logic             retire;
    logic             commit;
    logic [HST_W-1:0] rep_next;
    logic [CNT_W-1:0] rep_cnt_next;
    logic [      5:0] head;
    logic [      3:0] count;
    logic [      5:0] head_next;
    logic [      5:0] idx;
    logic [      5:0] group;
    logic             group_held;
    logic [      5:0] start;
    logic [CE_W-1:0]  fixed;
    logic [HST_W-1:0] exp_hist;
    logic [CNT_W-1:0] exp_cnt;
    logic [      4:0] exp_ptr;

    logic [HST_W-1:0] final_a;
    logic [CNT_W-1:0] final_cnt_a;
    logic [      4:0] cmt_ptr_a;

    assign retire = rt_valid[0] && rt_hart == hart;
    assign commit = cmt_valid[0] && hart_p3 == hart;
    assign head   = env_head[hart*6+:6];
    assign count  = env_count[hart*4+:4];
    assign idx    = rd_idx[hart*6+:6];
    assign fixed  = (hart == 0) ? rd_fixed0 : rd_fixed1;

    // Retired blocks in lane order
    always_comb begin
      rep_next     = rep_q[hart];
      rep_cnt_next = rep_cnt_q[hart];
      for (int lane = 0; lane < 2; lane++) begin
        if (retire && rt_valid[lane]) begin
          rep_next     = hist_block(rep_next, rt_entry[lane*CE_W+:CE_W], 1'b1, rt_outcome[lane*4+:4]);
          rep_cnt_next = cnt_block(rep_cnt_next, rt_entry[lane*CE_W+:CE_W], 1'b1, rt_outcome[lane*4+:4], WATCH);
        end
      end
    end

    // Committed path after lane 0
    assign final_a     = hist_block(final_q[hart], entry_p3[0+:CE_W], 1'b0, 4'd0);
    assign final_cnt_a = cnt_block(final_cnt_q[hart], entry_p3[0+:CE_W], 1'b0, 4'd0, WATCH);
    assign cmt_ptr_a   = ras_ptr_op(cmt_ptr_q[hart], ce_ras_op(entry_p3[0+:CE_W]));

    // Repair base and replay. A retire of another entry in the same cycle is
    // applied first, as for a flush-all. The group base serves only when it
    // is held and not younger than the redirected entry.
    assign head_next  = !retire ? head : rt_valid[1] ? ring_next(hart, ring_next(hart, head)) : ring_next(hart, head);
    assign group      = idx & GROUP_MASK;
    assign group_held = ring_dist(hart, head_next, group) <= ring_dist(hart, head_next, idx);
    assign start      = group_held ? group : head_next;

    always_comb begin
      logic [5:0] step;
      exp_hist = group_held ? pre_hist_q[group] : rep_next;
      exp_cnt  = group_held ? pre_cnt_q[group] : rep_cnt_next;
      for (int offset = 0; offset < SNAP_INTERVAL; offset++) begin
        step = start + 6'(offset);
        if (step < idx) begin
          exp_hist = hist_block(exp_hist, record(step), 1'b0, 4'd0);
          exp_cnt  = cnt_block(exp_cnt, record(step), 1'b0, 4'd0, WATCH);
        end else if (step == idx) begin
          exp_hist = hist_block(exp_hist, fixed, 1'b0, 4'd0);
          exp_cnt  = cnt_block(exp_cnt, fixed, 1'b0, 4'd0, WATCH);
        end
      end
      exp_ptr = ras_ptr_op(pre_ptr_q[idx], rd_ras_op[hart*2+:2]);

      // A flush-all restarts from the retired path
      if (rd_all[hart]) begin
        exp_hist = rep_next;
        exp_cnt  = rep_cnt_next;
        exp_ptr  = (count - 4'(retire) - 4'(retire && rt_valid[1]) != 4'd0) ? pre_ptr_q[head_next] : cmt_ptr_q[hart];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        final_q[hart]     <= '0;
        rep_q[hart]       <= '0;
        final_cnt_q[hart] <= '0;
        rep_cnt_q[hart]   <= '0;
        cmt_ptr_q[hart]   <= '0;
        pend_q[hart]      <= 1'b0;
        last_q[hart]      <= 1'b0;
        exp_hist_q[hart]  <= '0;
        exp_cnt_q[hart]   <= '0;
        exp_ptr_q[hart]   <= '0;
      end else begin
        rep_q[hart]     <= rep_next;
        rep_cnt_q[hart] <= rep_cnt_next;
        last_q[hart]    <= !rd_valid[hart] && pend_q[hart] && !hist_repairing[hart];
        if (rd_valid[hart]) begin
          final_q[hart]     <= exp_hist;
          final_cnt_q[hart] <= exp_cnt;
          cmt_ptr_q[hart]   <= exp_ptr;
          pend_q[hart]      <= 1'b1;
          exp_hist_q[hart]  <= exp_hist;
          exp_cnt_q[hart]   <= exp_cnt;
          exp_ptr_q[hart]   <= exp_ptr;
        end else begin
          if (commit && !cmt_valid[1]) begin
            final_q[hart]     <= final_a;
            final_cnt_q[hart] <= final_cnt_a;
            cmt_ptr_q[hart]   <= cmt_ptr_a;
          end else if (commit) begin
            final_q[hart]     <= hist_block(final_a, entry_p3[CE_W+:CE_W], 1'b0, 4'd0);
            final_cnt_q[hart] <= cnt_block(final_cnt_a, entry_p3[CE_W+:CE_W], 1'b0, 4'd0, WATCH);
            cmt_ptr_q[hart]   <= ras_ptr_op(cmt_ptr_a, ce_ras_op(entry_p3[CE_W+:CE_W]));
          end
          if (pend_q[hart] && last_q[hart]) pend_q[hart] <= 1'b0;
        end
      end
    end
  end

  // Committed-path state before each entry, lane 1 after lane 0
  always_ff @(posedge clk) begin
    if (cmt_valid[0]) begin
      pre_hist_q[cmt_idx[5:0]] <= final_q[hart_p3];
      pre_cnt_q[cmt_idx[5:0]]  <= final_cnt_q[hart_p3];
      pre_ptr_q[cmt_idx[5:0]]  <= cmt_ptr_q[hart_p3];
    end
    if (cmt_valid[1]) begin
      pre_hist_q[cmt_idx[11:6]] <= hart_p3 ? g_hist[1].final_a : g_hist[0].final_a;
      pre_cnt_q[cmt_idx[11:6]]  <= hart_p3 ? g_hist[1].final_cnt_a : g_hist[0].final_cnt_a;
      pre_ptr_q[cmt_idx[11:6]]  <= hart_p3 ? g_hist[1].cmt_ptr_a : g_hist[0].cmt_ptr_a;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Packed views for the simulation checker
  logic [2*HST_W-1:0]   sva_exp_hist;
  logic [2*HST_W-1:0]   sva_rep;
  logic [       19:0]   sva_final_cnt;
  logic [       19:0]   sva_rep_cnt;
  logic [       19:0]   sva_exp_cnt;
  logic [       19:0]   sva_shadow_rep_cnt;
  logic [        9:0]   sva_exp_ptr;
  logic [        9:0]   sva_model_ptr;
  logic [2*STACK_W-1:0] sva_model_stack;
  logic [2*STACK_W-1:0] sva_written;

  for (genvar hart = 0; hart < 2; hart++) begin : g_view
    assign sva_exp_hist[hart*HST_W+:HST_W] = exp_hist_q[hart];
    assign sva_rep[hart*HST_W+:HST_W]      = rep_q[hart];
    assign sva_final_cnt[hart*10+:10]      = hist_final_cnt_q[hart*AKB_LOOP_CNT_ALL+WATCH_LOOP*CNT_W+:CNT_W];
    assign sva_rep_cnt[hart*10+:10]        = hist_rep_cnt_q[hart*AKB_LOOP_CNT_ALL+WATCH_LOOP*CNT_W+:CNT_W];
    assign sva_exp_cnt[hart*10+:10]        = exp_cnt_q[hart];
    assign sva_shadow_rep_cnt[hart*10+:10] = rep_cnt_q[hart];
    assign sva_exp_ptr[hart*5+:5]          = exp_ptr_q[hart];
    assign sva_model_ptr[hart*5+:5]        = model_ptr_q[hart];
    for (genvar entry = 0; entry < RAS_DEPTH; entry++) begin : g_entry
      assign sva_model_stack[hart*STACK_W+entry*PC_W+:PC_W] = model_stack_q[hart][entry];
      assign sva_written[hart*STACK_W+entry*PC_W+:PC_W]     = {PC_W{model_written_q[hart][entry]}};
    end
  end

  for (genvar hart = 0; hart < 2; hart++) begin : g_check
    logic             done;
    logic [HST_W-1:0] spec;
    logic [HST_W-1:0] final_h;
    logic [HST_W-1:0] rep;
    logic [CNT_W-1:0] final_cnt;
    logic [CNT_W-1:0] rep_cnt;
    logic [      4:0] ptr;
    logic [STACK_W-1:0] stack;
    logic [STACK_W-1:0] model_stack;

    // The hart stops repairing in the cycle of its last replay step, whose
    // result is registered at the end of that cycle
    assign done      = pend_q[hart] && last_q[hart];
    assign spec      = hist_spec_q[hart*HST_W+:HST_W];
    assign final_h   = hist_final_q[hart*HST_W+:HST_W];
    assign rep       = hist_rep_q[hart*HST_W+:HST_W];
    assign final_cnt = hist_final_cnt_q[hart*AKB_LOOP_CNT_ALL+WATCH_LOOP*CNT_W+:CNT_W];
    assign rep_cnt   = hist_rep_cnt_q[hart*AKB_LOOP_CNT_ALL+WATCH_LOOP*CNT_W+:CNT_W];
    assign ptr       = ras_ptr_q[hart*5+:5];
    assign stack     = ras_stack_q[hart*STACK_W+:STACK_W];

    logic [STACK_W-1:0] written;

    for (genvar entry = 0; entry < RAS_DEPTH; entry++) begin : g_entry
      assign model_stack[entry*PC_W+:PC_W] = model_stack_q[hart][entry];
      assign written[entry*PC_W+:PC_W]     = {PC_W{model_written_q[hart][entry]}};
    end

    always @(posedge clk) begin
      if (rst_n) begin
        if (CHECK_MASK[0]) begin
          ast_spec : assert property (!done || spec == exp_hist_q[hart]);
          ast_final : assert property (!done || final_h == exp_hist_q[hart]);
        end
        if (CHECK_MASK[3]) begin
          ast_final_count : assert property (!done || final_cnt == exp_cnt_q[hart]);
        end
        if (CHECK_MASK[1]) begin
          ast_ras_ptr : assert property (!done || ptr == exp_ptr_q[hart]);
          ast_ras_stack : assert property (!done || (ptr == model_ptr_q[hart]
                                                     && (stack & written) == (model_stack & written)));
        end
        if (CHECK_MASK[2]) begin
          ast_replica : assert property (rep == rep_q[hart]);
          ast_replica_count : assert property (rep_cnt == rep_cnt_q[hart]);
        end
        cov_done : cover property (done);
        cov_pair : cover property (cmt_valid == 2'b11 && hart_p3 == hart);
      end
    end
  end

endmodule
