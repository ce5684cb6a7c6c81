// =============================================================================
// akb_pipe_select.v
// Hart select, P0 issue and per-hart PC registers
// =============================================================================

module akb_pipe_select (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        ctl_two_hart,
    input  wire        ctl_sweep,
    input  wire        ctl_drain,
    input  wire        ctl_hart_hold,
    input  wire [11:0] ftq_free,
    input  wire [ 1:0] ftq_rd_valid_rd,
    input  wire [93:0] ftq_rd_next_pc_rd,
    input  wire [ 1:0] hist_repairing,
    input  wire        trn_level_high,
    input  wire        l0_hit_p0,
    input  wire [46:0] l0_next_pc_p0,
    input  wire        pipe_valid_p1,
    input  wire        pipe_hart_p1,
    input  wire        pipe_valid_p2,
    input  wire        pipe_hart_p2,
    input  wire        pipe_valid_p3,
    input  wire        pipe_hart_p3,
    input  wire        pipe_p1_override,
    input  wire [46:0] pipe_next_pc_p1,
    input  wire        pipe_p3_override,
    input  wire [46:0] pipe_next_pc_p3,
    input  wire [ 1:0] pipe_park_valid,
    input  wire [ 1:0] pipe_park_ready,
    output wire        pipe_valid_p0,
    output wire        pipe_hart_p0,
    output wire [46:0] pipe_pc_p0,
    output wire        pipe_blank_p0,
    output wire [46:0] pipe_pred_p0,
    output wire [42:0] pipe_seq_p0,
    output wire [ 1:0] pipe_pc_valid_p0,
    output wire [ 1:0] pipe_first_p0,
    output wire [ 1:0] pipe_eligible_p0,
    output wire        pipe_train_take_p0,
    output wire        pipe_train_lost_p0
);

  // The shared definitions hold far more than this module uses.
  // verilator lint_off UNUSEDPARAM
  `include "akb_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer FREE_W = AKB_FTQ_IDX_W;

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------
  reg  [                       1:0] pipe_slot_cnt_q;
  reg                               pipe_last_q;
  reg                               pipe_older_q;

  wire [             AKB_HARTS-1:0] pipe_ready_p0;
  wire [    AKB_HARTS*AKB_PC_W-1:0] pipe_pc_all_p0;
  wire [AKB_HARTS*AKB_REGION_W-1:0] pipe_seq_all_p0;
  wire                              pipe_prefer_p0;
  wire                              pipe_pick_p0;
  wire                              pipe_l0_use_p0;

  // --------------------------------------------------------------------------
  // Training slot
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_slot_cnt_q <= 2'd0;
    end else begin
      pipe_slot_cnt_q <= pipe_slot_cnt_q + 2'd1;
    end
  end

  wire pipe_slot_due = trn_level_high & (pipe_slot_cnt_q == 2'd3);

  // --------------------------------------------------------------------------
  // Hart pick
  // --------------------------------------------------------------------------
  // A restart block goes ahead of a sequential one, and of two restarts the
  // older goes first. Two restarts that wait in the same cycle would
  // otherwise cost the older one a cycle of its repair limit. A restart block
  // is never held back for the training slot, to keep the repair within its
  // limit.
  //
  // The pick is worked out for each of the four redirect valids and the
  // valids select the result, because they arrive late in the cycle and a
  // pick behind them missed the clock at the P0 PC.
  wire [AKB_HARTS-1:0] pipe_base_p0;

  assign pipe_prefer_p0 = ~pipe_last_q;

  // Result: pick, eligible harts, training slot taken
  function [3:0] pick_of;
    input [1:0] ready;
    input [1:0] first;
    input slot_due;
    input prefer;
    input older;
    reg take;
    reg [1:0] eligible;
    reg [1:0] restart;
    reg rr_pick;
    reg pick;
    begin
      take     = slot_due & ~|(ready & first);
      eligible = ready & {2{~take}};
      restart  = eligible & first;
      rr_pick  = eligible[prefer] ? prefer : ~prefer;
      pick     = (restart == 2'b11) ? older :
                 (restart == 2'b10) ? 1'b1 :
                 (restart == 2'b01) ? 1'b0 : rr_pick;
      pick_of  = {pick, eligible, take};
    end
  endfunction

  wire [3:0] pipe_pick_none = pick_of(pipe_base_p0, pipe_first_p0, pipe_slot_due, pipe_prefer_p0,
                                      pipe_older_q);
  wire [3:0] pipe_pick_rd0 = pick_of(pipe_base_p0 & 2'b10, pipe_first_p0, pipe_slot_due,
                                     pipe_prefer_p0, pipe_older_q);
  wire [3:0] pipe_pick_rd1 = pick_of(pipe_base_p0 & 2'b01, pipe_first_p0, pipe_slot_due,
                                     pipe_prefer_p0, pipe_older_q);
  wire [3:0] pipe_pick_both = pick_of(2'b00, pipe_first_p0, pipe_slot_due, pipe_prefer_p0,
                                      pipe_older_q);

  reg [3:0] pipe_pick_sel;
  always @(*) begin
    case (ftq_rd_valid_rd)
      2'b00:   pipe_pick_sel = pipe_pick_none;
      2'b01:   pipe_pick_sel = pipe_pick_rd0;
      2'b10:   pipe_pick_sel = pipe_pick_rd1;
      default: pipe_pick_sel = pipe_pick_both;
    endcase
  end

  assign pipe_pick_p0 = pipe_pick_sel[3];
  assign pipe_eligible_p0 = pipe_pick_sel[2:1];
  assign pipe_train_take_p0 = pipe_pick_sel[0];
  assign pipe_train_lost_p0 = pipe_train_take_p0 & (|pipe_ready_p0);

  assign pipe_valid_p0 = |pipe_eligible_p0;
  assign pipe_hart_p0 = pipe_pick_p0;
  assign pipe_pc_p0 = pipe_pc_all_p0[pipe_pick_p0*AKB_PC_W+:AKB_PC_W];
  assign pipe_blank_p0 = ctl_sweep | ctl_drain;
  assign pipe_seq_p0 = pipe_seq_all_p0[pipe_pick_p0*AKB_REGION_W+:AKB_REGION_W];

  assign pipe_l0_use_p0 = l0_hit_p0 & ~pipe_blank_p0;
  assign pipe_pred_p0 = pipe_l0_use_p0 ? l0_next_pc_p0 : {pipe_seq_p0, {AKB_OFF_W{1'b0}}};

  // Hart 0 goes first after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_last_q <= 1'b1;
    end else if (pipe_valid_p0) begin
      pipe_last_q <= pipe_pick_p0;
    end
  end

  // Older restart, the hart whose redirect was accepted first. Redirects of
  // both harts in one cycle leave the order to the round robin.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_older_q <= 1'b0;
    end else if (ftq_rd_valid_rd == 2'b01) begin
      pipe_older_q <= 1'b1;
    end else if (ftq_rd_valid_rd == 2'b10) begin
      pipe_older_q <= 1'b0;
    end else if (ftq_rd_valid_rd == 2'b11) begin
      pipe_older_q <= ~pipe_last_q;
    end
  end

  // --------------------------------------------------------------------------
  // Per-hart state
  // --------------------------------------------------------------------------
  genvar h;
  generate
    for (h = 0; h < AKB_HARTS; h = h + 1) begin : g_hart
      localparam [AKB_HART_W-1:0] HART = h;

      reg  [    AKB_PC_W-1:0] pc_q;
      reg                     pc_valid_q;
      reg                     first_q;
      reg  [    AKB_PC_W-1:0] pc_d;

      wire [      FREE_W-1:0] free;
      wire [             1:0] inflight;
      wire                    credit_ok;
      wire                    other_park_ready;
      wire                    mode_ok;
      wire [AKB_REGION_W-1:0] seq;
      wire                    issue;
      wire                    load_rd;
      wire                    load_p3;
      wire                    load_p1;
      wire                    load_l0;
      wire                    load_seq;
      wire                    hold;

      // Credit check
      assign free = ftq_free[h*FREE_W+:FREE_W];
      assign inflight = {1'b0, pipe_valid_p1 & (pipe_hart_p1 == HART)}
                      + {1'b0, pipe_valid_p2 & (pipe_hart_p2 == HART)}
                      + {1'b0, pipe_valid_p3 & (pipe_hart_p3 == HART)};
      assign credit_ok = free > ({{(FREE_W - 2) {1'b0}}, inflight} + {{(FREE_W - 1) {1'b0}}, 1'b1});

      // Eligibility
      assign other_park_ready = pipe_park_ready[AKB_HARTS-1-h];
      assign mode_ok = (h == 0) | ctl_two_hart;
      assign pipe_base_p0[h] = pc_valid_q & mode_ok & ~ctl_hart_hold & ~pipe_park_valid[h]
                             & ~other_park_ready & (credit_ok | first_q) & ~hist_repairing[h];
      assign pipe_ready_p0[h] = pipe_base_p0[h] & ~ftq_rd_valid_rd[h];

      // Sequential successor
      assign seq = pc_q[AKB_PC_W-1:AKB_OFF_W] + {{(AKB_REGION_W - 1) {1'b0}}, 1'b1};
      assign pipe_seq_all_p0[h*AKB_REGION_W+:AKB_REGION_W] = seq;
      assign pipe_pc_all_p0[h*AKB_PC_W+:AKB_PC_W] = pc_q;

      // PC register priority
      assign issue = pipe_valid_p0 & (pipe_pick_p0 == HART);
      assign load_rd = ftq_rd_valid_rd[h];
      assign load_p3 = ~load_rd & pipe_p3_override & (pipe_hart_p3 == HART);
      assign load_p1 = ~load_rd & ~load_p3 & pipe_p1_override & (pipe_hart_p1 == HART);
      assign load_l0 = ~load_rd & ~load_p3 & ~load_p1 & issue & pipe_l0_use_p0;
      assign load_seq = ~load_rd & ~load_p3 & ~load_p1 & issue & ~pipe_l0_use_p0;
      assign hold = ~load_rd & ~load_p3 & ~load_p1 & ~issue;

      // The L0 next PC is the latest input, so it only meets its own select.
      always @(*) begin
        pc_d = ({AKB_PC_W{load_rd}} & ftq_rd_next_pc_rd[h*AKB_PC_W+:AKB_PC_W])
             | ({AKB_PC_W{load_p3}} & pipe_next_pc_p3)
             | ({AKB_PC_W{load_p1}} & pipe_next_pc_p1)
             | ({AKB_PC_W{load_l0}} & l0_next_pc_p0)
             | ({AKB_PC_W{load_seq}} & {seq, {AKB_OFF_W{1'b0}}})
             | ({AKB_PC_W{hold}} & pc_q);
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pc_q       <= {AKB_PC_W{1'b0}};
          pc_valid_q <= 1'b0;
          first_q    <= 1'b0;
        end else begin
          pc_q <= pc_d;
          if (load_rd) begin
            pc_valid_q <= 1'b1;
            first_q    <= 1'b1;
          end else if (issue) begin
            first_q <= 1'b0;
          end
        end
      end

      assign pipe_pc_valid_p0[h] = pc_valid_q;
      assign pipe_first_p0[h] = first_q;
    end
  endgenerate

endmodule
