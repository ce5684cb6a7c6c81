// =============================================================================
// akb_formal_sva.sv
// Proof properties as concurrent assertions for simulation
// =============================================================================

// ============================================================================
// Recency stack order, bound into the history unit
// ============================================================================

module akb_fv_rs_sva #(
    parameter int RS_DEPTH = 36
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [2*(48+RS_DEPTH*22)-1:0] hist_spec_q,
    input logic [2*(48+RS_DEPTH*22)-1:0] hist_final_q,
    input logic [2*(48+RS_DEPTH*22)-1:0] hist_rep_q
);

  `include "akb_defs.vh"

  localparam int HST_W = AKB_GHIST_W + AKB_PATH_W + RS_DEPTH * AKB_RS_ENTRY_W;

  `include "akb_fv_rs.svh"

  default clocking sva_cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  for (genvar hart = 0; hart < 2; hart++) begin : g_hart
    logic [HST_W-1:0] spec;
    logic [HST_W-1:0] final_h;
    logic [HST_W-1:0] rep;

    assign spec    = hist_spec_q[hart*HST_W+:HST_W];
    assign final_h = hist_final_q[hart*HST_W+:HST_W];
    assign rep     = hist_rep_q[hart*HST_W+:HST_W];

    ap_spec_prefix : assert property (rs_prefix(spec));
    ap_spec_unique : assert property (rs_unique(spec));
    ap_spec_order : assert property (rs_order(spec));
    ap_final_prefix : assert property (rs_prefix(final_h));
    ap_final_unique : assert property (rs_unique(final_h));
    ap_final_order : assert property (rs_order(final_h));
    ap_rep_prefix : assert property (rs_prefix(rep));
    ap_rep_unique : assert property (rs_unique(rep));
    ap_rep_order : assert property (rs_order(rep));

    cp_spec_full : cover property (rs_entry(spec, RS_DEPTH)[AKB_RSE_VALID_BIT]);
  end

endmodule

// ============================================================================
// Repair to the committed path, bound into the repair property module
// ============================================================================

module akb_fv_repair_sva #(
    parameter int RS_DEPTH  = 4,
    parameter int RAS_DEPTH = 4
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [                   1:0] rd_valid,
    input logic [                   1:0] pend_q,
    input logic [                   1:0] hist_repairing,
    input logic [2*(48+RS_DEPTH*22)-1:0] hist_spec_q,
    input logic [2*(48+RS_DEPTH*22)-1:0] hist_final_q,
    input logic [2*(48+RS_DEPTH*22)-1:0] hist_rep_q,
    input logic [2*(48+RS_DEPTH*22)-1:0] exp_hist,
    input logic [2*(48+RS_DEPTH*22)-1:0] shadow_rep,
    input logic [                  19:0] final_cnt,
    input logic [                  19:0] rep_cnt,
    input logic [                  19:0] exp_cnt,
    input logic [                  19:0] shadow_rep_cnt,
    input logic [                   9:0] ras_ptr_q,
    input logic [                   9:0] exp_ptr,
    input logic [                   9:0] model_ptr,
    input logic [   2*RAS_DEPTH*47-1:0] ras_stack_q,
    input logic [   2*RAS_DEPTH*47-1:0] model_stack,
    input logic [   2*RAS_DEPTH*47-1:0] written
);

  localparam int HST_W   = 48 + RS_DEPTH * 22;
  localparam int STACK_W = RAS_DEPTH * 47;

  default clocking sva_cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  for (genvar hart = 0; hart < 2; hart++) begin : g_hart
    logic last_q;
    logic done;

    // The repaired histories show one cycle after the last replay step,
    // which is the first cycle with hist_repairing low
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) last_q <= 1'b0;
      else last_q <= !rd_valid[hart] && pend_q[hart] && !hist_repairing[hart];
    end

    assign done = pend_q[hart] && last_q;

    ap_spec : assert property (done |-> hist_spec_q[hart*HST_W+:HST_W] == exp_hist[hart*HST_W+:HST_W]);
    ap_final : assert property (done |-> hist_final_q[hart*HST_W+:HST_W] == exp_hist[hart*HST_W+:HST_W]);
    ap_final_count : assert property (done |-> final_cnt[hart*10+:10] == exp_cnt[hart*10+:10]);
    ap_ras_ptr : assert property (done |-> ras_ptr_q[hart*5+:5] == exp_ptr[hart*5+:5]);
    ap_ras_stack : assert property (done |-> ras_ptr_q[hart*5+:5] == model_ptr[hart*5+:5]
                                              && (ras_stack_q[hart*STACK_W+:STACK_W] & written[hart*STACK_W+:STACK_W])
                                                 == (model_stack[hart*STACK_W+:STACK_W]
                                                     & written[hart*STACK_W+:STACK_W]));
    ap_replica : assert property (hist_rep_q[hart*HST_W+:HST_W] == shadow_rep[hart*HST_W+:HST_W]);
    ap_replica_count : assert property (rep_cnt[hart*10+:10] == shadow_rep_cnt[hart*10+:10]);

    cp_done : cover property (done);
  end

endmodule

// ============================================================================
// Train once and in order, bound into the train property module
// ============================================================================

module akb_fv_train_sva #(
    parameter int FTQ_DEPTH = 4
) (
    input logic        clk,
    input logic        rst_n,
    input logic [11:0] ftq_free,
    input logic [13:0] ftq_count,
    input logic        ftq_mode,
    input logic [ 4:0] trn_pending,
    input logic [ 1:0] queue_ok,
    input logic [ 1:0] rt_ok,
    input logic [ 1:0] exp_rt,
    input logic [ 1:0] held,
    input logic [ 1:0] orphan,
    input logic        rt_second,
    input logic        trn_commit_valid,
    input logic [ 1:0] trn_bfn_bst_we,
    input logic [15:0] trn_bfn_bst_wrow,
    input logic [ 1:0] front_lanes,
    input logic [15:0] front_rows,
    input logic [ 4:0] jobs_q,
    input logic        trn_drop,
    input logic        trn_empty,
    input logic        job_arrive
);

  localparam logic [6:0] HALF = 7'(FTQ_DEPTH / 2);
  localparam logic [6:0] FULL = 7'(FTQ_DEPTH);

  default clocking sva_cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // A retire transfer reaches training once, in the cycle after the port,
  // at the head of its hart with the entries' own data and roles
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    ap_rt : assert property (rt_ok[lane]);
  end

  for (genvar hart = 0; hart < 2; hart++) begin : g_hart
    ap_queue : assert property (queue_ok[hart]);

    // Occupancy stays within the half of the hart
    logic [6:0] half_size;

    assign half_size = ftq_mode ? HALF : (hart == 0 ? FULL : 7'd0);

    ap_half : assert property (ftq_count[hart*7+:7] <= half_size
                               && 7'(ftq_free[hart*6+:6]) == half_size - ftq_count[hart*7+:7]);
    cp_full : cover property (ftq_mode && ftq_count[hart*7+:7] == HALF);
  end

  cp_pair_rt : cover property (exp_rt == 2'b11);

  // Jobs commit once, in creation order, unless dropped
  ap_job_commit : assert property (trn_commit_valid |-> jobs_q != 5'd0);
  ap_job_lanes : assert property (trn_commit_valid |-> trn_bfn_bst_we == front_lanes);
  ap_job_row_a : assert property (trn_commit_valid |-> trn_bfn_bst_wrow[7:0] == front_rows[7:0]);
  ap_job_row_b : assert property (trn_commit_valid && front_lanes[1] |-> trn_bfn_bst_wrow[15:8] == front_rows[15:8]);
  ap_job_drop : assert property (trn_drop |-> job_arrive);
  ap_job_room : assert property (jobs_q <= 5'd16);
  ap_job_enter : assert property (job_arrive |=> !trn_empty);
  ap_held_busy : assert property (|held || |orphan |-> !trn_empty);

  // Every job in the buffer leaves by a commit or a counted drop
  ap_job_kept : assert property (trn_pending == jobs_q);

  cp_drop : cover property (trn_drop);
  cp_commit : cover property (trn_commit_valid);
  cp_pair : cover property (trn_commit_valid && front_lanes == 2'b11);
  cp_split : cover property (rt_second);

endmodule

// ============================================================================
// Restart within the repair limit, bound into the progress top
// ============================================================================

module akb_fv_progress_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] ftq_rd_valid_rd,
    input logic [1:0] issue,
    input logic [1:0] pipe_valid_p0,
    input logic [1:0] wait_q,
    input logic [1:0] pipe_eligible_p0,
    input logic [1:0] pipe_first_p0,
    input logic       pipe_hart_p0,
    input logic       older
);

  default clocking sva_cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The port is one cycle before the accepted redirect, so the restart block
  // issues at most five cycles after it unless a newer redirect restarts it
  for (genvar hart = 0; hart < 2; hart++) begin : g_hart
    ap_limit : assert property (ftq_rd_valid_rd[hart] |-> ##[1:5] (issue[hart] || ftq_rd_valid_rd[hart]));
    cp_limit : cover property (ftq_rd_valid_rd[hart] ##1 (!issue[hart] && !ftq_rd_valid_rd[hart]) [* 4] ##1 issue[hart]);
    ap_alone : assert property (issue[hart] && wait_q[hart] |-> !pipe_valid_p0[1]);
  end

  // Of two waiting restarts the older goes first
  ap_order : assert property (pipe_eligible_p0 == 2'b11 && pipe_first_p0 == 2'b11 && wait_q == 2'b11
                              |-> pipe_hart_p0 == older);

endmodule
