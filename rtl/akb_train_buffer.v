// =============================================================================
// akb_train_buffer.v
// Sixteen-entry training update buffer
// =============================================================================

module akb_train_buffer #(
    parameter integer RS_DEPTH = 36
) (
    input wire clk,
    input wire rst_n,
    input wire ctl_sweep,

    // New job
    input wire                      trn_bld_valid_b2,
    input wire [8*RS_DEPTH+710-1:0] trn_bld_job_b2,
    input wire                      trn_bld_busy,

    // Oldest uncommitted job and the one behind it
    output wire                      trn_a_valid,
    output wire [               1:0] trn_a_need,
    output wire [8*RS_DEPTH+710-1:0] trn_a_job,
    output wire [             182:0] trn_a_loop,
    output wire [             255:0] trn_a_loop_hot,
    output wire [             182:0] trn_a_loop_next,
    output wire                      trn_b_valid,
    output wire [8*RS_DEPTH+710-1:0] trn_b_job,
    input  wire                      trn_commit,
    output wire                      trn_a_pop_new,
    output wire                      trn_b_pop_new,
    input  wire [               1:0] trn_a_got_keep,
    input  wire [               1:0] trn_a_got_new,
    output wire                      trn_a_pop,
    output wire                      trn_b_pop,

    // Oldest committed job with BTB or indirect writes left
    output wire         trn_post_valid,
    output wire [477:0] trn_post_wr,
    output wire [  1:0] trn_post_btb_pend,
    output wire [  1:0] trn_post_ind_pend,
    input  wire [  1:0] trn_post_btb_done,
    input  wire [  1:0] trn_post_ind_done,
    input  wire         trn_post_leave,
    input  wire         trn_post_slow_next,

    output wire trn_drop,
    output wire trn_level_high,
    output wire trn_empty
);

  /* verilator lint_off UNUSEDPARAM */
  `include "akb_defs.vh"
  `include "akb_train_job.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer JOBS = AKB_TJ_JOBS;
  localparam integer IDX_W = AKB_TJ_JOB_IDX_W;
  localparam integer CNT_W = AKB_TJ_CNT_W;
  localparam [CNT_W-1:0] CNT_FULL = JOBS[CNT_W-1:0];
  localparam [CNT_W-1:0] CNT_HIGH = AKB_TRAIN_SLOT_LEVEL[CNT_W-1:0];

  integer                     slot;

  // ===========================================================================
  // Storage
  // ===========================================================================
  wire    [JOBS*AKB_TJ_W-1:0] trn_job_flat;
  reg     [         JOBS-1:0] trn_used_q;

  // Uncommitted jobs in creation order
  reg     [        IDX_W-1:0] trn_pend_q                                   [0:JOBS-1];
  reg     [        IDX_W-1:0] trn_pend_rd_q;
  reg     [        IDX_W-1:0] trn_pend_wr_q;
  reg     [        CNT_W-1:0] trn_pend_cnt_q;

  // Committed jobs in commit order
  reg     [        IDX_W-1:0] trn_post_q                                   [0:JOBS-1];
  reg     [        IDX_W-1:0] trn_post_rd_q;
  reg     [        IDX_W-1:0] trn_post_wr_q;
  reg     [        CNT_W-1:0] trn_post_cnt_q;

  wire    [        CNT_W-1:0] trn_held = trn_pend_cnt_q + trn_post_cnt_q;

  // ===========================================================================
  // Window and post heads
  // ===========================================================================
  wire    [        IDX_W-1:0] trn_pend_rd_next = trn_pend_rd_q + 1'b1;
  wire    [        IDX_W-1:0] trn_a_idx = trn_pend_q[trn_pend_rd_q];
  wire    [        IDX_W-1:0] trn_b_idx = trn_pend_q[trn_pend_rd_next];
  wire    [        IDX_W-1:0] trn_post_rd_next = trn_post_rd_q + 1'b1;
  wire    [        IDX_W-1:0] trn_post2_idx = trn_post_q[trn_post_rd_next];

  assign trn_a_valid = (trn_pend_cnt_q != {CNT_W{1'b0}});
  assign trn_b_valid = (trn_pend_cnt_q > {{(CNT_W - 1) {1'b0}}, 1'b1});
  assign trn_b_job   = trn_job_flat[trn_b_idx*AKB_TJ_W+:AKB_TJ_W];

  wire [AKB_TJ_W-1:0] trn_post2_job = trn_job_flat[trn_post2_idx*AKB_TJ_W+:AKB_TJ_W];

  assign trn_post_valid = (trn_post_cnt_q != {CNT_W{1'b0}});

  // ===========================================================================
  // Drop
  // ===========================================================================
  // Fullness is the occupancy at the start of the cycle. The commit of the
  // cycle goes first, so the victim is the oldest job still uncommitted after
  // it, or the new job.
  wire trn_full = (trn_held == CNT_FULL);
  assign trn_drop = trn_bld_valid_b2 & trn_full;

  wire trn_drop_a = trn_drop & ~trn_commit & trn_a_valid;
  wire trn_drop_b = trn_drop & trn_commit & trn_b_valid;
  wire trn_drop_new = trn_drop & ~trn_drop_a & ~trn_drop_b;

  assign trn_a_pop = trn_commit | trn_drop_a;
  assign trn_b_pop = trn_drop_b;

  wire trn_push = trn_bld_valid_b2 & ~trn_drop_new;

  // ===========================================================================
  // Repeated BTB writes
  // ===========================================================================
  // A BTB write equal to the one committed before it finds the RAM already
  // holding its data, because BTB writes are done in commit order. It is
  // skipped at commit, unless it allocates among four valid ways, where the
  // LFSR picks a way anew. B's write follows A's write of its own job, and
  // the build stage has compared the two. The sweep clears the BTB and
  // forgets the last write.
  localparam integer TL_W = AKB_TL_W;
  localparam integer TP_LANE_W = AKB_TP_LANE_W;

  reg                        trn_last_valid_q;
  reg     [    AKB_PC_W-1:0] trn_last_pc_q;
  reg     [AKB_TL_BTB_W-1:0] trn_last_btb_q;

  // The oldest job is read through two registered copies of its index. The
  // commit fields that feed the loop table take an AND-OR mux on a one-hot
  // copy, because the index read from the order queue missed the clock. The
  // write fields have a mux of their own on a binary copy, so that they do
  // not load that select.
  reg     [       IDX_W-1:0] trn_a_copy_q;
  reg     [        JOBS-1:0] trn_a_hot_q;
  reg     [    AKB_TJ_W-1:0] trn_a_hot_job;
  integer                    hot_slot;

  always @* begin
    trn_a_hot_job = {AKB_TJ_W{1'b0}};
    for (hot_slot = 0; hot_slot < JOBS; hot_slot = hot_slot + 1) begin
      trn_a_hot_job = trn_a_hot_job
                    | (trn_job_flat[hot_slot*AKB_TJ_W+:AKB_TJ_W] & {AKB_TJ_W{trn_a_hot_q[hot_slot]}});
    end
  end

  assign trn_a_job = trn_a_hot_job;

  wire [AKB_TJ_W-1:0] trn_a_wjob = trn_job_flat[trn_a_copy_q*AKB_TJ_W+:AKB_TJ_W];

  wire [1:0] trn_a_btb;
  wire [1:0] trn_a_ind;
  wire [1:0] trn_a_repeat;
  wire [AKB_PC_W-1:0] trn_a_pc[0:1];
  wire [AKB_TL_BTB_W-1:0] trn_a_btb_wr[0:1];

  genvar lane;
  generate
    for (lane = 0; lane < AKB_LANES; lane = lane + 1) begin : g_repeat
      wire [TL_W-1:0] trn_rec = trn_a_wjob[lane*TL_W+:TL_W];
      wire trn_lfsr = trn_rec[AKB_TL_BTB_ALLOC_BIT] & (&trn_rec[AKB_TL_BTB_VWAYS_LSB+:AKB_BTB_WAYS]);
      wire trn_same_last = trn_last_valid_q & (trn_a_pc[lane] == trn_last_pc_q)
                         & (trn_a_btb_wr[lane] == trn_last_btb_q);

      assign trn_a_btb[lane] = trn_a_job[lane*TL_W+AKB_TL_BTB_WE_BIT];
      assign trn_a_ind[lane] = trn_a_job[lane*TL_W+AKB_TL_IND_WE_BIT];
      assign trn_a_pc[lane] = trn_rec[AKB_TL_PC_LSB+:AKB_PC_W];
      assign trn_a_btb_wr[lane] = trn_rec[AKB_TL_BTB_SET_LSB+:AKB_TL_BTB_W];

      if (lane == 0) begin : g_first
        assign trn_a_repeat[lane] = ~trn_lfsr & trn_same_last;
      end else begin : g_second
        assign trn_a_repeat[lane] = ~trn_lfsr
                                  & (trn_a_btb[0] ? trn_a_wjob[AKB_TJ_BTB_SAME_BIT] : trn_same_last);
      end
    end
  endgenerate

  wire [1:0] trn_a_btb_left = trn_a_btb & ~trn_a_repeat;
  wire trn_last_lane = trn_a_btb[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trn_last_valid_q <= 1'b0;
    end else if (ctl_sweep) begin
      trn_last_valid_q <= 1'b0;
    end else if (trn_commit && (|trn_a_btb)) begin
      trn_last_valid_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (trn_commit && (|trn_a_btb)) begin
      trn_last_pc_q  <= trn_a_pc[trn_last_lane];
      trn_last_btb_q <= trn_a_btb_wr[trn_last_lane];
    end
  end

  wire trn_to_post = trn_commit & (|{trn_a_btb_left, trn_a_ind});

  // ===========================================================================
  // Allocation
  // ===========================================================================
  reg [IDX_W-1:0] trn_free_idx;

  always @* begin
    trn_free_idx = {IDX_W{1'b0}};
    for (slot = JOBS - 1; slot >= 0; slot = slot - 1) begin
      if (!trn_used_q[slot]) begin
        trn_free_idx = slot[IDX_W-1:0];
      end
    end
  end

  wire [IDX_W-1:0] trn_new_idx = trn_drop_a ? trn_a_idx : (trn_drop_b ? trn_b_idx : trn_free_idx);

  // One register per entry keeps the records in flops, not an inferred memory
  genvar entry;
  generate
    for (entry = 0; entry < JOBS; entry = entry + 1) begin : g_job
      reg [AKB_TJ_W-1:0] trn_job_q;

      always @(posedge clk) begin
        if (trn_push && (trn_new_idx == entry[IDX_W-1:0])) begin
          trn_job_q <= trn_bld_job_b2;
        end
      end

      assign trn_job_flat[entry*AKB_TJ_W+:AKB_TJ_W] = trn_job_q;
    end
  endgenerate

  // ===========================================================================
  // Entry state
  // ===========================================================================
  wire [JOBS-1:0] trn_new_dec = {{(JOBS - 1) {1'b0}}, trn_push} << trn_new_idx;
  wire [JOBS-1:0] trn_a_dec = {{(JOBS - 1) {1'b0}}, 1'b1} << trn_a_idx;
  wire [JOBS-1:0] trn_b_dec = {{(JOBS - 1) {1'b0}}, 1'b1} << trn_b_idx;
  wire [JOBS-1:0] trn_post_dec = {{(JOBS - 1) {1'b0}}, 1'b1} << trn_post_q[trn_post_rd_q];

  wire [JOBS-1:0] trn_release = (trn_a_dec & {JOBS{(trn_commit & ~trn_to_post) | trn_drop_a}})
                              | (trn_b_dec & {JOBS{trn_drop_b}})
                              | (trn_post_dec & {JOBS{trn_post_leave}});

  // A committed job keeps the BTB writes of its lanes pending unless they were
  // skipped
  reg [1:0] trn_btb_pend_q[0:JOBS-1];
  wire [1:0] trn_new_btb = {
    trn_bld_job_b2[TL_W+AKB_TL_BTB_WE_BIT], trn_bld_job_b2[AKB_TL_BTB_WE_BIT]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trn_used_q <= {JOBS{1'b0}};
      for (slot = 0; slot < JOBS; slot = slot + 1) begin
        trn_btb_pend_q[slot] <= 2'b00;
      end
    end else begin
      trn_used_q <= (trn_used_q & ~trn_release) | trn_new_dec;
      for (slot = 0; slot < JOBS; slot = slot + 1) begin
        if (trn_new_dec[slot]) begin
          trn_btb_pend_q[slot] <= trn_new_btb;
        end else if (trn_a_dec[slot] && trn_commit) begin
          trn_btb_pend_q[slot] <= trn_btb_pend_q[slot] & ~trn_a_repeat;
        end
      end
    end
  end

  // ===========================================================================
  // Post register sets
  // ===========================================================================
  // The BTB and indirect writes leave from two register sets, one holding the
  // head of the post queue and one the job behind it, to keep the job mux out
  // of the BTB target encode. A set is loaded by the commit when the queue
  // holds at most one job, or from the queue when the set behind the head
  // is empty. The head moves to the other set when its last write is done,
  // so a write reaches the RAM in the same cycle as it would from the queue
  // itself, and the late write readies reach only the set pointer.
  reg trn_ptr_q;
  reg [1:0] trn_set_full_q;
  reg [1:0] trn_set_btb_q[0:1];
  reg [1:0] trn_set_ind_q[0:1];
  reg [AKB_TP_W-1:0] trn_set_wr_q[0:1];

  wire trn_post_two = (trn_post_cnt_q > {{(CNT_W - 1) {1'b0}}, 1'b1});
  wire trn_next_set = ~trn_ptr_q;

  // Fill of the set behind the head from the queue, else a commit
  wire trn_fill = trn_post_two & ~trn_set_full_q[trn_next_set];
  wire trn_take = trn_to_post & (trn_post_cnt_q < {{(CNT_W - 2) {1'b0}}, 2'd2});
  wire trn_take_set = trn_post_valid ? trn_next_set : trn_ptr_q;
  wire trn_load = trn_fill | trn_take;
  wire trn_load_set = trn_fill ? trn_next_set : trn_take_set;
  wire [AKB_TJ_W-1:0] trn_load_job = trn_fill ? trn_post2_job : trn_a_wjob;
  wire [1:0] trn_load_btb = trn_fill ? trn_btb_pend_q[trn_post2_idx] : trn_a_btb_left;
  wire [1:0] trn_load_ind = {trn_load_job[TL_W+AKB_TL_IND_WE_BIT], trn_load_job[AKB_TL_IND_WE_BIT]};

  reg [AKB_TP_W-1:0] trn_load_wr;

  always @* begin
    for (slot = 0; slot < AKB_LANES; slot = slot + 1) begin
      trn_load_wr[slot*TP_LANE_W+:AKB_PC_W] = trn_load_job[slot*TL_W+AKB_TL_PC_LSB+:AKB_PC_W];
      trn_load_wr[slot*TP_LANE_W+AKB_PC_W+:AKB_TL_WR_W] =
          trn_load_job[slot*TL_W+AKB_TL_WR_LSB+:AKB_TL_WR_W];
    end
  end

  genvar set;
  generate
    for (set = 0; set < 2; set = set + 1) begin : g_set
      wire trn_here_load = trn_load & (trn_load_set == set[0]);
      wire trn_here_head = (trn_ptr_q == set[0]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          trn_set_full_q[set] <= 1'b0;
          trn_set_btb_q[set]  <= 2'b00;
          trn_set_ind_q[set]  <= 2'b00;
        end else if (trn_here_load) begin
          trn_set_full_q[set] <= 1'b1;
          trn_set_btb_q[set]  <= trn_load_btb;
          trn_set_ind_q[set]  <= trn_load_ind;
        end else if (trn_here_head) begin
          trn_set_full_q[set] <= trn_set_full_q[set] & ~trn_post_leave;
          trn_set_btb_q[set]  <= trn_set_btb_q[set] & ~trn_post_btb_done;
          trn_set_ind_q[set]  <= trn_set_ind_q[set] & ~trn_post_ind_done;
        end
      end

      always @(posedge clk) begin
        if (trn_here_load) begin
          trn_set_wr_q[set] <= trn_load_wr;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trn_ptr_q <= 1'b0;
    end else if (trn_post_leave) begin
      trn_ptr_q <= ~trn_ptr_q;
    end
  end

  assign trn_post_btb_pend = trn_set_btb_q[trn_ptr_q];
  assign trn_post_ind_pend = trn_set_ind_q[trn_ptr_q];
  assign trn_post_wr       = trn_set_wr_q[trn_ptr_q];

  // ===========================================================================
  // Oldest job of the next cycle
  // ===========================================================================
  // Without a drop the oldest job of the next cycle is A, or B after a commit.
  // With a drop it is B, or the job behind B after a commit. A pushed job
  // stands in where that job is missing. Without a push the index stays on
  // the order queue's head, as the queue read would leave it. Every choice
  // is made from early state, and the commit, the drop and the push, which
  // follow the late build valid, only form the selects.
  //
  // The read needs are registered here because they start the commit. The
  // loop fields are registered because they start the chain of four slot
  // updates in the loop table, which the job mux left too late.
  localparam integer NEXT_W = 2 + AKB_TO_W;

  function [NEXT_W-1:0] trn_next_fields;
    input [AKB_TJ_W-1:0] job;
    trn_next_fields = {job[AKB_TJ_NEED1_BIT], job[AKB_TJ_NEED0_BIT], akb_loop_fields(job)};
  endfunction

  reg  [         1:0] trn_a_need_q;
  reg  [AKB_TO_W-1:0] trn_a_loop_q;

  wire [   IDX_W-1:0] trn_pend_rd_third = trn_pend_rd_q + {{(IDX_W - 2) {1'b0}}, 2'd2};
  wire [   IDX_W-1:0] trn_c_idx = trn_pend_q[trn_pend_rd_third];
  wire                trn_c_valid = (trn_pend_cnt_q > {{(CNT_W - 2) {1'b0}}, 2'd2});
  wire [AKB_TJ_W-1:0] trn_c_job = trn_job_flat[trn_c_idx*AKB_TJ_W+:AKB_TJ_W];

  // The commit and the drop drive a few select gates, not the width of the
  // mux, because they also feed the next trn_level_high.
  wire                trn_next_a = ~trn_commit & ~trn_drop & trn_a_valid;
  wire                trn_next_b = (trn_commit ^ trn_drop) & trn_b_valid;
  wire                trn_use_c = trn_commit & trn_drop & trn_c_valid;
  wire                trn_next_none = ~(trn_next_a | trn_next_b | trn_use_c);
  wire                trn_use_new = trn_next_none & trn_push;
  wire                trn_use_a = trn_next_a | (trn_next_none & ~trn_push & ~trn_commit);
  wire                trn_use_b = trn_next_b | (trn_next_none & ~trn_push & trn_commit);

  // The pushed job takes the free entry, or after a drop the victim's entry
  wire [   IDX_W-1:0] trn_new_next_idx = !trn_drop ? trn_free_idx
                                       : trn_commit ? trn_b_idx : trn_a_copy_q;
  wire [   IDX_W-1:0] trn_next_idx = ({IDX_W{trn_use_a}} & trn_a_copy_q)
                                   | ({IDX_W{trn_use_b}} & trn_b_idx)
                                   | ({IDX_W{trn_use_c}} & trn_c_idx)
                                   | ({IDX_W{trn_use_new}} & trn_new_next_idx);

  wire [  NEXT_W-1:0] trn_a_fields = {trn_a_need_q, trn_a_loop_q};
  wire [  NEXT_W-1:0] trn_b_fields = trn_next_fields(trn_b_job);
  wire [  NEXT_W-1:0] trn_c_fields = trn_next_fields(trn_c_job);
  wire [  NEXT_W-1:0] trn_new_fields = trn_next_fields(trn_bld_job_b2);
  wire [  NEXT_W-1:0] trn_a_next = ({NEXT_W{trn_use_a}} & trn_a_fields)
                                 | ({NEXT_W{trn_use_b}} & trn_b_fields)
                                 | ({NEXT_W{trn_use_c}} & trn_c_fields)
                                 | ({NEXT_W{trn_use_new}} & trn_new_fields);

  always @(posedge clk) begin
    trn_a_loop_q <= trn_a_next[0+:AKB_TO_W];
  end

  // The recorded loop ids are also held one-hot, so the loop table picks
  // its entries without a decoder at the start of the slot chain.
  localparam integer HOT_W = AKB_LOOP_ENTRIES;

  reg     [4*HOT_W-1:0] trn_a_loop_hot_q;
  integer               trn_hot_slot;

  always @(posedge clk) begin
    for (trn_hot_slot = 0; trn_hot_slot < 4; trn_hot_slot = trn_hot_slot + 1) begin
      trn_a_loop_hot_q[trn_hot_slot*HOT_W+:HOT_W] <= {{(HOT_W - 1) {1'b0}}, 1'b1}
          << trn_a_next[(trn_hot_slot/2)*AKB_TO_LANE_W+AKB_TO_ID_LSB+(trn_hot_slot%2)*AKB_LOOP_ID_W+:AKB_LOOP_ID_W];
    end
  end

  assign trn_a_need     = trn_a_need_q;
  assign trn_a_loop     = trn_a_loop_q;
  assign trn_a_loop_hot  = trn_a_loop_hot_q;
  assign trn_a_loop_next = trn_a_next[0+:AKB_TO_W];

  // ===========================================================================
  // Order queues
  // ===========================================================================
  wire [CNT_W-1:0] trn_pend_pops = {{(CNT_W - 1) {1'b0}}, trn_a_pop}
                                 + {{(CNT_W - 1) {1'b0}}, trn_b_pop};
  wire [CNT_W-1:0] trn_pend_cnt_d = trn_pend_cnt_q - trn_pend_pops
                                  + {{(CNT_W - 1) {1'b0}}, trn_push};
  wire [CNT_W-1:0] trn_post_cnt_d = trn_post_cnt_q + {{(CNT_W - 1) {1'b0}}, trn_to_post}
                                  - {{(CNT_W - 1) {1'b0}}, trn_post_leave};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trn_a_copy_q   <= {IDX_W{1'b0}};
      trn_a_need_q   <= 2'b00;
      trn_a_hot_q    <= {{(JOBS - 1) {1'b0}}, 1'b1};
      trn_pend_rd_q  <= {IDX_W{1'b0}};
      trn_pend_wr_q  <= {IDX_W{1'b0}};
      trn_pend_cnt_q <= {CNT_W{1'b0}};
      trn_post_rd_q  <= {IDX_W{1'b0}};
      trn_post_wr_q  <= {IDX_W{1'b0}};
      trn_post_cnt_q <= {CNT_W{1'b0}};
      for (slot = 0; slot < JOBS; slot = slot + 1) begin
        trn_pend_q[slot] <= {IDX_W{1'b0}};
        trn_post_q[slot] <= {IDX_W{1'b0}};
      end
    end else begin
      if (trn_push) begin
        trn_pend_q[trn_pend_wr_q] <= trn_new_idx;
        trn_pend_wr_q <= trn_pend_wr_q + 1'b1;
      end
      trn_pend_rd_q  <= trn_pend_rd_q + trn_pend_pops[IDX_W-1:0];
      trn_a_copy_q   <= trn_next_idx;
      trn_a_need_q   <= trn_a_next[AKB_TO_W+:2];
      trn_a_hot_q    <= {{(JOBS - 1) {1'b0}}, 1'b1} << trn_next_idx;
      trn_pend_cnt_q <= trn_pend_cnt_d;

      if (trn_to_post) begin
        trn_post_q[trn_post_wr_q] <= trn_a_idx;
        trn_post_wr_q <= trn_post_wr_q + 1'b1;
      end
      if (trn_post_leave) begin
        trn_post_rd_q <= trn_post_rd_q + 1'b1;
      end
      trn_post_cnt_q <= trn_post_cnt_d;
    end
  end

  // ===========================================================================
  // Status
  // ===========================================================================
  // Only a read of the oldest uncommitted job, or a BTB or indirect write that
  // has waited long, raises the level. Jobs that wait for their commit or for
  // writes just started do not.
  //
  // The level is a rule on the state at the start of the cycle, so it is
  // formed from the next state and leaves from a register. Formed from the
  // read flags in the cycle itself, it reached the P0 hart pick too late.
  //
  // The build valid arrives late and loads the selects of the next oldest
  // job, so the level is formed both without and with a new job, and the
  // build valid only picks one.
  wire             trn_drop_a_new = trn_full & ~trn_commit & trn_a_valid;
  wire             trn_drop_b_new = trn_full & trn_commit & trn_b_valid;
  wire             trn_push_new = ~trn_full | trn_drop_a_new | trn_drop_b_new;

  assign trn_a_pop_new = trn_commit | trn_drop_a_new;
  assign trn_b_pop_new = trn_drop_b_new;

  // Without a new job
  wire [CNT_W-1:0] trn_pend_keep = trn_pend_cnt_q - {{(CNT_W - 1) {1'b0}}, trn_commit};
  wire             trn_keep_a = ~trn_commit & trn_a_valid;
  wire             trn_keep_b = trn_commit & trn_b_valid;
  wire             trn_keep_none = ~(trn_keep_a | trn_keep_b);
  wire [1:0] trn_need_keep = ({2{trn_keep_a | (trn_keep_none & ~trn_commit)}} & trn_a_need_q)
                           | ({2{trn_keep_b | (trn_keep_none & trn_commit)}} & trn_b_fields[AKB_TO_W+:2]);
  wire trn_level_keep = ((trn_pend_keep + trn_post_cnt_d >= CNT_HIGH)
                         & (trn_pend_keep != {CNT_W{1'b0}}) & (|(trn_need_keep & ~trn_a_got_keep)))
                      | trn_post_slow_next;

  // With a new job
  wire [CNT_W-1:0] trn_pend_new = trn_pend_cnt_q - {{(CNT_W - 1) {1'b0}}, trn_a_pop_new}
                                - {{(CNT_W - 1) {1'b0}}, trn_b_pop_new}
                                + {{(CNT_W - 1) {1'b0}}, trn_push_new};
  wire             trn_new_a = ~trn_commit & ~trn_full & trn_a_valid;
  wire             trn_new_b = (trn_commit ^ trn_full) & trn_b_valid;
  wire             trn_new_c = trn_commit & trn_full & trn_c_valid;
  wire             trn_new_none = ~(trn_new_a | trn_new_b | trn_new_c);
  wire [1:0] trn_need_new = ({2{trn_new_a | (trn_new_none & ~trn_push_new & ~trn_commit)}} & trn_a_need_q)
                          | ({2{trn_new_b | (trn_new_none & ~trn_push_new & trn_commit)}} & trn_b_fields[AKB_TO_W+:2])
                          | ({2{trn_new_c}} & trn_c_fields[AKB_TO_W+:2])
                          | ({2{trn_new_none & trn_push_new}} & trn_new_fields[AKB_TO_W+:2]);
  wire trn_level_new = ((trn_pend_new + trn_post_cnt_d >= CNT_HIGH)
                        & (trn_pend_new != {CNT_W{1'b0}}) & (|(trn_need_new & ~trn_a_got_new)))
                     | trn_post_slow_next;

  reg  trn_level_high_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trn_level_high_q <= 1'b0;
    end else begin
      trn_level_high_q <= trn_bld_valid_b2 ? trn_level_new : trn_level_keep;
    end
  end

  assign trn_level_high = trn_level_high_q;
  assign trn_empty = (trn_held == {CNT_W{1'b0}}) & ~trn_bld_busy;

endmodule
