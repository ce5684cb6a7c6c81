// =============================================================================
// akb_train_rmw.v
// Status and weight read-modify-write and job commit
// =============================================================================

module akb_train_rmw #(
    parameter integer RS_DEPTH = 36
) (
    input wire clk,
    input wire rst_n,

    // Window from the update buffer
    input  wire                       trn_a_valid,
    input  wire [10*RS_DEPTH+329-1:0] trn_a_job,
    input  wire                       trn_b_valid,
    // Only the read rows and read needs of the second job are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [10*RS_DEPTH+329-1:0] trn_b_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                       trn_a_pop,
    input  wire                       trn_b_pop,
    output wire                       trn_commit,
    output wire                       trn_a_wait,

    // Threshold and count of the commit cycle
    input wire [7:0] bfn_theta,
    input wire [5:0] bfn_tc,

    // Read ports, data one cycle after the grant
    input  wire                   bfn_rd0_grant,
    input  wire [           31:0] bfn_bst_rdata_tr,
    input  wire                   bfn_rd1_grant,
    input  wire [          167:0] bfn_w2d_rdata_tr,
    input  wire [RS_DEPTH*14-1:0] bfn_w1d_rdata_tr,
    output wire                   trn_bfn_rd0_valid,
    output wire [            7:0] trn_bfn_bst_row,
    output wire                   trn_bfn_rd1_valid,
    output wire [            7:0] trn_bfn_w2d_row,
    output wire [ RS_DEPTH*8-1:0] trn_bfn_w1d_row,

    // Commit writes
    output wire                   trn_bfn_bst_we,
    output wire [            7:0] trn_bfn_bst_wrow,
    output wire [           31:0] trn_bfn_bst_wdata,
    output wire [           31:0] trn_bfn_bst_wmask,
    output wire                   trn_bfn_w2d_we,
    output wire [            7:0] trn_bfn_w2d_wrow,
    output wire [          167:0] trn_bfn_w2d_wdata,
    output wire [   RS_DEPTH-1:0] trn_bfn_w1d_we,
    output wire [ RS_DEPTH*8-1:0] trn_bfn_w1d_wrow,
    output wire [RS_DEPTH*14-1:0] trn_bfn_w1d_wdata,
    output wire                   trn_bfn_theta_we,
    output wire [            7:0] trn_bfn_theta,
    output wire [            5:0] trn_bfn_tc,
    output wire                   trn_loop_valid,
    output wire                   trn_loop_hart,
    output wire [            1:0] trn_loop_slot_valid,
    output wire [           93:0] trn_loop_pc,
    output wire [            1:0] trn_loop_taken,
    output wire [            1:0] trn_loop_hit,
    output wire [           11:0] trn_loop_id,
    output wire [           19:0] trn_loop_cnt,
    output wire [            1:0] trn_loop_alloc
);

  // Shared definitions, not all of which are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "akb_defs.vh"
  `include "akb_train_job.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PC_W = AKB_PC_W;
  localparam integer W_W = AKB_W_W;
  localparam integer RS_W = RS_DEPTH * AKB_W1D_ROW_W;
  localparam integer ROW0_W = AKB_BST_ROW_BITS;
  localparam integer W1D_W = RS_DEPTH * AKB_W1D_ROW_BITS;
  localparam integer ROW1_W = AKB_W2D_ROW_BITS + W1D_W;
  localparam integer SLOT2D_W = AKB_W2D_TERMS * W_W;
  localparam [W_W-1:0] W_MAX = 7'sd63;
  localparam [W_W-1:0] W_MIN = -7'sd64;
  localparam [AKB_THETA_W-1:0] THETA_MAX = 8'd255;
  localparam signed [AKB_TC_W:0] TC_RISE = 7'sd31;
  localparam signed [AKB_TC_W:0] TC_FALL = -7'sd32;

  integer term;
  integer slot;
  integer depth;
  integer source;

  // Saturating step of one weight
  function [W_W-1:0] trn_w_step;
    input [W_W-1:0] weight;
    input up;
    begin
      if (up) begin
        trn_w_step = (weight == W_MAX) ? weight : weight + 1'b1;
      end else begin
        trn_w_step = (weight == W_MIN) ? weight : weight - 1'b1;
      end
    end
  endfunction

  // ===========================================================================
  // Window jobs
  // ===========================================================================
  wire trn_a_need0 = trn_a_job[AKB_TJ_NEED0_BIT];
  wire trn_a_need1 = trn_a_job[AKB_TJ_NEED1_BIT];
  wire [AKB_BST_ROW_W-1:0] trn_a_bst_row = trn_a_job[AKB_TJ_BST_ROW_LSB+:AKB_BST_ROW_W];
  wire [AKB_W2D_ROW_W-1:0] trn_a_w2d_row = trn_a_job[AKB_TJ_W2D_ROW_LSB+:AKB_W2D_ROW_W];
  wire [RS_W-1:0] trn_a_w1d_row = trn_a_job[AKB_TJ_W1D_ROW_LSB+:RS_W];

  wire trn_b_need0 = trn_b_job[AKB_TJ_NEED0_BIT];
  wire trn_b_need1 = trn_b_job[AKB_TJ_NEED1_BIT];
  wire [AKB_BST_ROW_W-1:0] trn_b_bst_row = trn_b_job[AKB_TJ_BST_ROW_LSB+:AKB_BST_ROW_W];
  wire [AKB_W2D_ROW_W-1:0] trn_b_w2d_row = trn_b_job[AKB_TJ_W2D_ROW_LSB+:AKB_W2D_ROW_W];
  wire [RS_W-1:0] trn_b_w1d_row = trn_b_job[AKB_TJ_W1D_ROW_LSB+:RS_W];

  // ===========================================================================
  // Read data sets
  // ===========================================================================
  // Port 0 brings the status row and port 1 the 2D row above the 1D rows.
  // Two register sets hold the read data of the window. trn_wsel_q names the
  // set of the oldest job; the sets swap roles when that job leaves.
  reg trn_wsel_q;
  reg [1:0] trn_has0_q;
  reg [1:0] trn_has1_q;
  reg [ROW0_W-1:0] trn_row0_q[0:1];
  reg [ROW1_W-1:0] trn_row1_q[0:1];
  reg trn_fly0_q;
  reg trn_fly0_set_q;
  reg trn_fly1_q;
  reg trn_fly1_set_q;

  wire trn_set_a = trn_wsel_q;
  wire trn_set_b = ~trn_wsel_q;

  wire [1:0] trn_arr0 = {trn_fly0_q & trn_fly0_set_q, trn_fly0_q & ~trn_fly0_set_q};
  wire [1:0] trn_arr1 = {trn_fly1_q & trn_fly1_set_q, trn_fly1_q & ~trn_fly1_set_q};

  wire [ROW0_W-1:0] trn_live0 = bfn_bst_rdata_tr;
  wire [ROW1_W-1:0] trn_live1 = {bfn_w2d_rdata_tr, bfn_w1d_rdata_tr};

  wire trn_a_got0 = trn_has0_q[trn_set_a] | trn_arr0[trn_set_a];
  wire trn_a_got1 = trn_has1_q[trn_set_a] | trn_arr1[trn_set_a];
  wire trn_b_got0 = trn_has0_q[trn_set_b] | trn_arr0[trn_set_b];
  wire trn_b_got1 = trn_has1_q[trn_set_b] | trn_arr1[trn_set_b];

  wire [ROW0_W-1:0] trn_a_row0 = trn_has0_q[trn_set_a] ? trn_row0_q[trn_set_a] : trn_live0;
  wire [ROW1_W-1:0] trn_a_row1 = trn_has1_q[trn_set_a] ? trn_row1_q[trn_set_a] : trn_live1;

  // ===========================================================================
  // Read requests
  // ===========================================================================
  wire trn_a_req0 = trn_a_valid & trn_a_need0 & ~trn_a_got0;
  wire trn_a_req1 = trn_a_valid & trn_a_need1 & ~trn_a_got1;
  wire trn_b_req0 = trn_b_valid & trn_b_need0 & ~trn_b_got0;
  wire trn_b_req1 = trn_b_valid & trn_b_need1 & ~trn_b_got1;

  assign trn_bfn_rd0_valid = trn_a_req0 | trn_b_req0;
  assign trn_bfn_bst_row   = trn_a_req0 ? trn_a_bst_row : trn_b_bst_row;
  assign trn_bfn_rd1_valid = trn_a_req1 | trn_b_req1;
  assign trn_bfn_w2d_row   = trn_a_req1 ? trn_a_w2d_row : trn_b_w2d_row;
  assign trn_bfn_w1d_row   = trn_a_req1 ? trn_a_w1d_row : trn_b_w1d_row;

  // The oldest job still waits for a read that was not granted before this
  // cycle. Everything here is a register, for the training slot of P0.
  assign trn_a_wait = trn_a_req0 | trn_a_req1;

  wire trn_rd0_set = trn_a_req0 ? trn_set_a : trn_set_b;
  wire trn_rd1_set = trn_a_req1 ? trn_set_a : trn_set_b;

  // ===========================================================================
  // Commit
  // ===========================================================================
  assign trn_commit = trn_a_valid & (~trn_a_need0 | trn_a_got0) & (~trn_a_need1 | trn_a_got1);

  wire [AKB_BST_ROW_BITS-1:0] trn_a_bst = trn_a_row0;
  wire [AKB_W2D_ROW_BITS-1:0] trn_a_w2d = trn_a_row1[W1D_W+:AKB_W2D_ROW_BITS];
  wire [           W1D_W-1:0] trn_a_w1d = trn_a_row1[0+:W1D_W];

  wire [                 2:0] trn_a_src = trn_a_job[AKB_TJ_SRC_LSB+:3];
  wire [                11:0] trn_a_off = trn_a_job[AKB_TJ_OFF_LSB+:12];
  wire [                 2:0] trn_a_taken = trn_a_job[AKB_TJ_TAKEN_LSB+:3];
  wire [                 1:0] trn_train = trn_a_job[AKB_TJ_TRAIN_LSB+:2];
  wire [                 1:0] trn_wrong = trn_a_job[AKB_TJ_WRONG_LSB+:2];
  wire [    AKB_UNFILT_W-1:0] trn_a_ghist = trn_a_job[AKB_TJ_GHIST_LSB+:AKB_UNFILT_W];
  wire [        RS_DEPTH-1:0] trn_a_rs_valid = trn_a_job[AKB_TJ_RS_VALID_LSB+:RS_DEPTH];
  wire [        RS_DEPTH-1:0] trn_a_rs_out = trn_a_job[AKB_TJ_RS_OUT_LSB+:RS_DEPTH];

  // ---------------------------------------------------------------------------
  // Status rule
  // ---------------------------------------------------------------------------
  reg  [AKB_BST_ROW_BITS-1:0] trn_bst_new;
  reg  [AKB_BST_ROW_BITS-1:0] trn_bst_mask;
  reg  [                 1:0] trn_status;
  reg  [       AKB_OFF_W-1:0] trn_status_off;

  always @* begin
    trn_bst_new  = trn_a_bst;
    trn_bst_mask = {AKB_BST_ROW_BITS{1'b0}};
    for (source = 0; source < 3; source = source + 1) begin
      trn_status_off = trn_a_off[source*AKB_OFF_W+:AKB_OFF_W];
      trn_status     = trn_bst_new[trn_status_off*2+:2];
      if (trn_a_src[source]) begin
        case (trn_status)
          AKB_ST_UNSEEN: trn_status = trn_a_taken[source] ? AKB_ST_BIASED_T : AKB_ST_BIASED_NT;
          AKB_ST_BIASED_NT: if (trn_a_taken[source]) trn_status = AKB_ST_NON_BIASED;
          AKB_ST_BIASED_T: if (!trn_a_taken[source]) trn_status = AKB_ST_NON_BIASED;
          default: ;
        endcase
        trn_bst_new[trn_status_off*2+:2]  = trn_status;
        trn_bst_mask[trn_status_off*2+:2] = 2'b11;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Weight rule
  // ---------------------------------------------------------------------------
  reg [AKB_W2D_ROW_BITS-1:0] trn_w2d_new;
  reg [           W1D_W-1:0] trn_w1d_new;
  reg                        trn_x;

  always @* begin
    trn_x       = 1'b1;
    trn_w2d_new = trn_a_w2d;
    for (slot = 0; slot < 2; slot = slot + 1) begin
      if (trn_train[slot]) begin
        for (term = 0; term < AKB_W2D_TERMS; term = term + 1) begin
          trn_x = (term == 0) ? 1'b1 : trn_a_ghist[(term>0)?term-1 : 0];
          trn_w2d_new[slot*SLOT2D_W+term*W_W+:W_W] =
              trn_w_step(trn_a_w2d[slot*SLOT2D_W+term*W_W+:W_W], trn_x == trn_a_taken[slot]);
        end
      end
    end

    trn_w1d_new = trn_a_w1d;
    for (depth = 0; depth < RS_DEPTH; depth = depth + 1) begin
      for (slot = 0; slot < 2; slot = slot + 1) begin
        if (trn_train[slot] && trn_a_rs_valid[depth]) begin
          trn_w1d_new[depth*AKB_W1D_ROW_BITS+slot*W_W+:W_W] = trn_w_step(
            trn_a_w1d[depth*AKB_W1D_ROW_BITS+slot*W_W+:W_W],
            trn_a_rs_out[depth] == trn_a_taken[slot]
          );
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Threshold rule, slot 0 first
  // ---------------------------------------------------------------------------
  // A training slot with the right sign was small against the threshold of
  // its creation cycle, so it counts down whatever the threshold is now.
  reg        [AKB_THETA_W-1:0] trn_theta_new;
  reg signed [   AKB_TC_W-1:0] trn_tc_new;
  reg signed [     AKB_TC_W:0] trn_tc_step;

  always @* begin
    trn_theta_new = bfn_theta;
    trn_tc_new    = bfn_tc;
    for (slot = 0; slot < 2; slot = slot + 1) begin
      trn_tc_step = {trn_tc_new[AKB_TC_W-1], trn_tc_new};
      if (trn_train[slot] && trn_wrong[slot]) begin
        trn_tc_step = trn_tc_step + 7'sd1;
        if (trn_tc_step >= TC_RISE) begin
          if (trn_theta_new != THETA_MAX) begin
            trn_theta_new = trn_theta_new + 1'b1;
          end
          trn_tc_step = 7'sd0;
        end
      end else if (trn_train[slot]) begin
        trn_tc_step = trn_tc_step - 7'sd1;
        if (trn_tc_step <= TC_FALL) begin
          if (trn_theta_new != {AKB_THETA_W{1'b0}}) begin
            trn_theta_new = trn_theta_new - 1'b1;
          end
          trn_tc_step = 7'sd0;
        end
      end
      trn_tc_new = trn_tc_step[AKB_TC_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Commit writes
  // ---------------------------------------------------------------------------
  wire trn_any_train = |trn_train;

  assign trn_bfn_bst_we    = trn_commit & (|trn_a_src);
  assign trn_bfn_bst_wrow  = trn_a_bst_row;
  assign trn_bfn_bst_wdata = trn_bst_new;
  assign trn_bfn_bst_wmask = trn_bst_mask;
  assign trn_bfn_w2d_we    = trn_commit & trn_any_train;
  assign trn_bfn_w2d_wrow  = trn_a_w2d_row;
  assign trn_bfn_w2d_wdata = trn_w2d_new;
  assign trn_bfn_w1d_we    = {RS_DEPTH{trn_commit & trn_any_train}} & trn_a_rs_valid;
  assign trn_bfn_w1d_wrow  = trn_a_w1d_row;
  assign trn_bfn_w1d_wdata = trn_w1d_new;
  assign trn_bfn_theta_we  = trn_commit & trn_any_train;
  assign trn_bfn_theta     = trn_theta_new;
  assign trn_bfn_tc        = trn_tc_new;

  wire [1:0] trn_loop_sv = trn_a_job[AKB_TJ_LOOP_SV_LSB+:2];
  wire [PC_W-AKB_OFF_W-1:0] trn_a_region = trn_a_job[AKB_TJ_PC_LSB+AKB_OFF_W+:PC_W-AKB_OFF_W];

  assign trn_loop_valid = trn_commit & (|trn_loop_sv);
  assign trn_loop_hart = trn_a_job[AKB_TJ_HART_BIT];
  assign trn_loop_slot_valid = trn_loop_sv & {2{trn_commit}};
  assign trn_loop_pc = {
    trn_a_region, trn_a_off[AKB_OFF_W+:AKB_OFF_W], trn_a_region, trn_a_off[0+:AKB_OFF_W]
  };
  assign trn_loop_taken = trn_a_taken[1:0];
  assign trn_loop_hit = trn_a_job[AKB_TJ_LOOP_HIT_LSB+:2];
  assign trn_loop_id = trn_a_job[AKB_TJ_LOOP_ID_LSB+:12];
  assign trn_loop_cnt = trn_a_job[AKB_TJ_LOOP_CNT_LSB+:20];
  // The FTQ rewrites a corrected slot's direction, so the final direction of a
  // slot without a loop hit is taken from the sign of its recorded sum.
  assign trn_loop_alloc = trn_wrong;

  // ===========================================================================
  // Forwarding of the commit into the younger job's data
  // ===========================================================================
  wire [ROW0_W-1:0] trn_fwd_mask0;
  wire [ROW0_W-1:0] trn_fwd_data0 = trn_bst_new;
  wire [ROW1_W-1:0] trn_fwd_mask1;
  wire [ROW1_W-1:0] trn_fwd_data1 = {trn_w2d_new, trn_w1d_new};

  assign trn_fwd_mask0 =
      trn_bst_mask & {AKB_BST_ROW_BITS{trn_bfn_bst_we & (trn_a_bst_row == trn_b_bst_row)}};
  assign trn_fwd_mask1[W1D_W+:AKB_W2D_ROW_BITS] =
      {AKB_W2D_ROW_BITS{trn_bfn_w2d_we & (trn_a_w2d_row == trn_b_w2d_row)}};

  genvar bank;
  generate
    for (bank = 0; bank < RS_DEPTH; bank = bank + 1) begin : g_fwd
      assign trn_fwd_mask1[bank*AKB_W1D_ROW_BITS+:AKB_W1D_ROW_BITS] = {
        AKB_W1D_ROW_BITS{
          trn_bfn_w1d_we[bank]
          & (trn_a_w1d_row[bank*AKB_W1D_ROW_W+:AKB_W1D_ROW_W]
             == trn_b_w1d_row[bank*AKB_W1D_ROW_W+:AKB_W1D_ROW_W])
        }
      };
    end
  endgenerate

  // ===========================================================================
  // Set state
  // ===========================================================================
  wire [1:0] trn_popped = trn_wsel_q ? {trn_a_pop, trn_b_pop} : {trn_b_pop, trn_a_pop};

  // Only the younger set takes the commit of the older job
  wire [1:0] trn_fwd = {trn_commit & trn_set_b, trn_commit & ~trn_set_b};

  reg [ROW0_W-1:0] trn_row0_d[0:1];
  reg [ROW1_W-1:0] trn_row1_d[0:1];
  integer set;

  always @* begin
    for (set = 0; set < 2; set = set + 1) begin
      trn_row0_d[set] = trn_arr0[set] ? trn_live0 : trn_row0_q[set];
      trn_row1_d[set] = trn_arr1[set] ? trn_live1 : trn_row1_q[set];
      if (trn_fwd[set]) begin
        trn_row0_d[set] = (trn_row0_d[set] & ~trn_fwd_mask0) | (trn_fwd_data0 & trn_fwd_mask0);
        trn_row1_d[set] = (trn_row1_d[set] & ~trn_fwd_mask1) | (trn_fwd_data1 & trn_fwd_mask1);
      end
    end
  end

  always @(posedge clk) begin
    for (set = 0; set < 2; set = set + 1) begin
      if (trn_arr0[set] || trn_fwd[set]) begin
        trn_row0_q[set] <= trn_row0_d[set];
      end
      if (trn_arr1[set] || trn_fwd[set]) begin
        trn_row1_q[set] <= trn_row1_d[set];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trn_has0_q <= 2'b00;
      trn_has1_q <= 2'b00;
    end else begin
      trn_has0_q <= (trn_has0_q | trn_arr0) & ~trn_popped;
      trn_has1_q <= (trn_has1_q | trn_arr1) & ~trn_popped;
    end
  end

  // Reads in flight; a read for a job that leaves in the grant cycle is dropped
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trn_wsel_q     <= 1'b0;
      trn_fly0_q     <= 1'b0;
      trn_fly0_set_q <= 1'b0;
      trn_fly1_q     <= 1'b0;
      trn_fly1_set_q <= 1'b0;
    end else begin
      if (trn_a_pop && !trn_b_pop) begin
        trn_wsel_q <= ~trn_wsel_q;
      end
      trn_fly0_q     <= bfn_rd0_grant & ~trn_popped[trn_rd0_set];
      trn_fly0_set_q <= trn_rd0_set;
      trn_fly1_q     <= bfn_rd1_grant & ~trn_popped[trn_rd1_set];
      trn_fly1_set_q <= trn_rd1_set;
    end
  end

endmodule
