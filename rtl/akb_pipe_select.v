// =============================================================================
// akb_pipe_select.v
// Hart select, P0 pair issue and per-hart candidate registers
// =============================================================================

module akb_pipe_select (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         ctl_two_hart,
    input  wire         ctl_sweep,
    input  wire         ctl_drain,
    input  wire         ctl_hart_hold,
    input  wire [ 35:0] ftq_free_cmt_n,
    input  wire [  1:0] ftq_rd_valid_rd,
    input  wire [ 93:0] ftq_rd_next_pc_rd,
    input  wire [  1:0] ftq_rd_exe_rd,
    input  wire [  1:0] hist_repairing,
    input  wire         trn_level_high,
    input  wire [  1:0] l0_hit_p0,
    input  wire [ 93:0] l0_next_pc_p0,
    input  wire [  1:0] l0_an_valid_p0,
    input  wire [ 93:0] l0_an_pc_p0,
    input  wire         l0_a_leave_p0,
    input  wire         pipe_hart_p1,
    input  wire         pipe_hart_p2,
    input  wire         pipe_hart_p3,
    input  wire [  1:0] pipe_early_p1_d,
    input  wire [  1:0] pipe_early_p2_d,
    input  wire [  1:0] pipe_early_p3_d,
    input  wire         pipe_p1_override,
    input  wire         pipe_p1_disc_b,
    input  wire [ 46:0] pipe_next_pc_p1,
    input  wire         pipe_p3_override,
    input  wire [ 46:0] pipe_next_pc_p3,
    input  wire [  1:0] pipe_cmt_valid,
    input  wire [  1:0] pipe_park_valid,
    input  wire [  1:0] pipe_park_ready,
    output wire [  1:0] pipe_valid_p0,
    output wire         pipe_hart_p0,
    output wire [ 93:0] pipe_pc_p0,
    output wire [187:0] pipe_hart_pc_p0,
    output wire         pipe_blank_p0,
    output wire [ 46:0] pipe_expect_p0,
    output wire [ 85:0] pipe_seq_p0,
    output wire [  1:0] pipe_cause_p0,
    output wire [  1:0] pipe_pc_valid_p0,
    output wire [  1:0] pipe_first_p0,
    output wire [  1:0] pipe_eligible_p0,
    output wire [  1:0] pipe_credit2_p0,
    output wire         pipe_older_p0,
    output wire         pipe_train_take_p0,
    output wire         pipe_train_lost_p0
);

  // The shared definitions hold far more than this module uses.
  // verilator lint_off UNUSEDPARAM
  `include "akb_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer FREE_W = AKB_FTQ_IDX_W;
  localparam integer PC_W = AKB_PC_W;
  localparam integer REGION_W = AKB_REGION_W;
  localparam integer OFF_W = AKB_OFF_W;
  localparam integer HALF_BIT = OFF_W;  // pc[5] is P[4]

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------
  reg  [                     1:0] pipe_slot_cnt_q;
  reg                             pipe_last_q;
  reg                             pipe_older_q;
  reg                             pipe_two_hart_q;
  wire                            pipe_mode_apply;

  wire [           AKB_HARTS-1:0] pipe_ready_p0;
  wire [           AKB_HARTS-1:0] pipe_base_p0;
  wire [           AKB_HARTS-1:0] pipe_pair_p0;
  wire [      AKB_HARTS*PC_W-1:0] pipe_a_all_p0;
  wire [      AKB_HARTS*PC_W-1:0] pipe_b_all_p0;
  wire [AKB_HARTS*2*REGION_W-1:0] pipe_seq_all_p0;
  wire [  AKB_HARTS*REGION_W-1:0] pipe_key_plus1_p0;
  wire [         AKB_HARTS*2-1:0] pipe_cause_all_p0;
  wire                            pipe_prefer_p0;
  wire                            pipe_pick_p0;

  // Region plus one, built from prefix ANDs. Written as an add, synthesis
  // shared one adder among the successors behind the late issue select. The
  // ANDs form a log-depth prefix tree, because a chain of them set the path
  // from the PC register through the blank B PC to the L0 search.
  function [REGION_W-1:0] region_inc;
    input [REGION_W-1:0] region;
    reg [REGION_W-1:0] ones;
    integer span;
    integer bit_index;
    begin
      ones = region;
      for (span = 1; span < REGION_W; span = span * 2) begin
        for (bit_index = REGION_W - 1; bit_index >= span; bit_index = bit_index - 1) begin
          ones[bit_index] = ones[bit_index] & ones[bit_index-span];
        end
      end
      region_inc[0] = ~region[0];
      for (bit_index = 1; bit_index < REGION_W; bit_index = bit_index + 1) begin
        region_inc[bit_index] = region[bit_index] ^ ones[bit_index-1];
      end
    end
  endfunction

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

  // Turn of the training slot, which it takes when the level is high
  wire pipe_slot_turn = (pipe_slot_cnt_q == 2'd3);

  // --------------------------------------------------------------------------
  // Hart-mode apply
  // --------------------------------------------------------------------------
  // The new mode applies in the first cycle with the new ctl_two_hart, in
  // which the FTQ restarts its halves. Both PC-valid bits are cleared then,
  // and no hart issues in that cycle from the PC it held before the change.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_two_hart_q <= 1'b0;
    end else begin
      pipe_two_hart_q <= ctl_two_hart;
    end
  end

  assign pipe_mode_apply = (ctl_two_hart != pipe_two_hart_q);

  // --------------------------------------------------------------------------
  // Hart pick
  // --------------------------------------------------------------------------
  // A restart block goes ahead of a sequential one, and of two restarts the
  // older goes first. A restart block is never held back for the training
  // slot, to keep the repair within its limit.
  //
  // The pick is worked out for each of the four redirect valids and both
  // training levels, which then select the result, because they arrive late
  // in the cycle and a pick behind them missed the clock at the P0 PC.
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
      take = slot_due & ~|(ready & first);
      eligible = ready & {2{~take}};
      restart = eligible & first;
      rr_pick = eligible[prefer] ? prefer : ~prefer;
      pick     = (restart == 2'b11) ? older :
                 (restart == 2'b10) ? 1'b1 :
                 (restart == 2'b01) ? 1'b0 : rr_pick;
      pick_of = {pick, eligible, take};
    end
  endfunction

  reg [8*4-1:0] pipe_pick_all;
  integer rd_case;
  integer level;
  always @(*) begin
    for (rd_case = 0; rd_case < 4; rd_case = rd_case + 1) begin
      for (level = 0; level < 2; level = level + 1) begin
        pipe_pick_all[(rd_case*2+level)*4+:4] = pick_of(
            pipe_base_p0 & ~rd_case[1:0], pipe_first_p0, pipe_slot_turn & (level == 1),
            pipe_prefer_p0, pipe_older_q
        );
      end
    end
  end

  wire [3:0] pipe_pick_sel = pipe_pick_all[{ftq_rd_valid_rd, trn_level_high}*4+:4];

  assign pipe_pick_p0       = pipe_pick_sel[3];
  assign pipe_eligible_p0   = pipe_pick_sel[2:1];
  assign pipe_train_take_p0 = pipe_pick_sel[0];
  assign pipe_train_lost_p0 = pipe_train_take_p0 & (|pipe_ready_p0);

  // --------------------------------------------------------------------------
  // Issued pair
  // --------------------------------------------------------------------------
  wire pipe_issue_p0 = |pipe_eligible_p0;

  assign pipe_valid_p0 = {pipe_issue_p0 & pipe_pair_p0[pipe_pick_p0], pipe_issue_p0};
  assign pipe_hart_p0 = pipe_pick_p0;
  assign pipe_pc_p0 = {
    pipe_b_all_p0[pipe_pick_p0*PC_W+:PC_W], pipe_a_all_p0[pipe_pick_p0*PC_W+:PC_W]
  };
  assign pipe_blank_p0 = ctl_sweep | ctl_drain;
  assign pipe_seq_p0 = pipe_seq_all_p0[pipe_pick_p0*2*REGION_W+:2*REGION_W];
  assign pipe_cause_p0 = pipe_cause_all_p0[pipe_pick_p0*2+:2];
  assign pipe_older_p0 = pipe_older_q;

  // The last valid block of the pair is checked in P1 against the A PC that
  // P0 loads after the pair. The L0 hits arrive last, so they select last.
  wire pipe_key_b_p0 = pipe_pair_p0[pipe_pick_p0];
  wire pipe_hit_a_p0 = pipe_key_b_p0 ? l0_a_leave_p0 : l0_hit_p0[0];
  wire pipe_hit_b_p0 = pipe_key_b_p0 & ~l0_a_leave_p0 & l0_hit_p0[1];
  wire [PC_W-1:0] pipe_key_seq_p0 = {
    pipe_key_plus1_p0[pipe_pick_p0*REGION_W+:REGION_W], {OFF_W{1'b0}}
  };

  assign pipe_expect_p0 = ({PC_W{pipe_hit_a_p0}} & l0_next_pc_p0[0+:PC_W])
                        | ({PC_W{pipe_hit_b_p0}} & l0_next_pc_p0[PC_W+:PC_W])
                        | ({PC_W{~pipe_hit_a_p0 & ~pipe_hit_b_p0}} & pipe_key_seq_p0);

  // Hart 0 goes first after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_last_q <= 1'b1;
    end else if (pipe_issue_p0) begin
      pipe_last_q <= pipe_pick_p0;
    end
  end

  // Older restart, the hart whose redirect was accepted first. Of two
  // redirects accepted in one cycle the execute one is older, and hart 0 goes
  // first when both came from the same kind of port.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_older_q <= 1'b0;
    end else if (ftq_rd_valid_rd == 2'b01) begin
      pipe_older_q <= 1'b1;
    end else if (ftq_rd_valid_rd == 2'b10) begin
      pipe_older_q <= 1'b0;
    end else if (ftq_rd_valid_rd == 2'b11) begin
      pipe_older_q <= ftq_rd_exe_rd[1] & ~ftq_rd_exe_rd[0];
    end
  end

  // --------------------------------------------------------------------------
  // Per-hart candidate pairs
  // --------------------------------------------------------------------------
  genvar h;
  genvar cmt;
  genvar over;
  generate
    for (h = 0; h < AKB_HARTS; h = h + 1) begin : g_hart
      localparam [AKB_HART_W-1:0] HART = h;

      reg  [    PC_W-1:0] a_q;
      reg  [    PC_W-1:0] b_q;
      reg                 b_valid_q;
      reg  [         1:0] cause_q;
      reg                 pc_valid_q;
      reg                 first_q;
      reg  [    PC_W-1:0] a_base;
      reg  [    PC_W-1:0] a_d;
      reg  [    PC_W-1:0] b_d;
      reg                 b_valid_base;
      reg  [         1:0] cause_base;
      wire                b_valid_d;
      wire [         1:0] cause_d;

      reg                 credit_q;
      reg                 credit2_q;
      wire [         2:0] inflight_rest_n;
      wire [         2:0] inflight_p2_hot;
      wire [         2:0] inflight_p2_disc_hot;
      wire [         1:0] inflight_p1_n;
      wire                p1_kill;
      wire                p3_kill;
      wire [         2:0] credit_keep;
      wire [         2:0] credit2_keep;
      wire [         2:0] credit_over;
      wire [         2:0] credit2_over;
      wire [         2:0] credit_pick;
      wire [         2:0] credit2_pick;
      wire                credit_d;
      wire                credit2_d;
      wire                credit_ok;
      wire                credit2_ok;
      wire                other_park_ready;
      wire                mode_ok;
      wire                want_b;
      wire                pair;
      wire [REGION_W-1:0] a_plus1;
      wire [REGION_W-1:0] a_plus2;
      wire [REGION_W-1:0] a_plus3;
      wire [REGION_W-1:0] b_plus1;
      wire [REGION_W-1:0] b_plus2;
      wire [REGION_W-1:0] key_plus1;
      wire [REGION_W-1:0] key_plus2;
      wire [    PC_W-1:0] l0_c;
      wire [    PC_W-1:0] l0_d;
      wire                l0_d_valid;
      wire                hit_a;
      wire                hit_b;
      wire                key_hit;
      wire                issue;
      wire                load_rd;
      wire                load_p3;
      wire                over_p1;
      wire                load_p1;
      wire                base_l0_a;
      wire                base_l0_b;
      wire                base_seq;
      wire                base_hold;

      // Credit check, both lanes of every stage counted
      //
      // The check is registered from the free count and the stage valids of
      // the next cycle, because the subtract and compare behind the FTQ count
      // missed the clock at the hart pick. Only the P3 blocks are added ahead
      // of the compares. The blocks that move to P2 and P1 arrive last, so
      // their counts only select among the compares. The counts are taken
      // ahead of the P1 checks, and the discard of B and the P1 override of
      // P0 pick among the results at the last level, because behind them the
      // override's fan-out set the path to these registers.
      //
      // The P3 check comes last. The check is made for each free count of the
      // FTQ, with the stages kept and with the stages emptied by a P3
      // override of the hart, and the override and the commit valids pick the
      // result. With the FTQ adders and these compares behind them, the path
      // missed the clock at these registers.
      assign inflight_rest_n = {3{pipe_hart_p2 == HART}}
                             & ({2'b00, pipe_early_p3_d[0]} + {2'b00, pipe_early_p3_d[1]});
      assign inflight_p2_hot = (pipe_hart_p1 == HART) ? {
        pipe_early_p2_d[1], pipe_early_p2_d[0] & ~pipe_early_p2_d[1], ~pipe_early_p2_d[0]
      } : 3'b001;
      assign inflight_p2_disc_hot = (pipe_hart_p1 == HART) ? {
        1'b0, pipe_early_p2_d[0], ~pipe_early_p2_d[0]
      } : 3'b001;
      assign inflight_p1_n = {2{pipe_hart_p0 == HART}}
                           & {pipe_early_p1_d[0] & pipe_early_p1_d[1], pipe_early_p1_d[0] ^ pipe_early_p1_d[1]};

      // A P1 override of the hart in P0 leaves no block in P1
      assign p1_kill = pipe_p1_override & (pipe_hart_p1 == pipe_hart_p0);

      for (cmt = 0; cmt < 3; cmt = cmt + 1) begin : g_cmt
        wire [FREE_W-1:0] free_n;
        wire [       6:1] over_n;
        wire [       3:0] over_p2_n;
        wire [       3:0] over_p2_disc_n;
        wire [       3:0] credit_live;

        assign free_n = ftq_free_cmt_n[(h*3+cmt)*FREE_W+:FREE_W];

        for (over = 1; over <= 6; over = over + 1) begin : g_over
          assign over_n[over] = free_n > ({{(FREE_W - 3) {1'b0}}, inflight_rest_n} + over);
        end

        // Compares for each P1 count, picked by the P2 count first
        for (over = 0; over < 4; over = over + 1) begin : g_by_p1
          assign over_p2_n[over] = (inflight_p2_hot[0] & over_n[over+1])
                                 | (inflight_p2_hot[1] & over_n[over+2])
                                 | (inflight_p2_hot[2] & over_n[over+3]);
          assign over_p2_disc_n[over] = (inflight_p2_disc_hot[0] & over_n[over+1])
                                      | (inflight_p2_disc_hot[1] & over_n[over+2])
                                      | (inflight_p2_disc_hot[2] & over_n[over+3]);
        end

        // One and two free entries, with B in P2 and with B discarded
        assign credit_live[0] = inflight_p1_n[1] ? over_p2_n[2] : inflight_p1_n[0] ? over_p2_n[1] : over_p2_n[0];
        assign credit_live[1] = inflight_p1_n[1] ? over_p2_n[3] : inflight_p1_n[0] ? over_p2_n[2] : over_p2_n[1];
        assign credit_live[2] = inflight_p1_n[1] ? over_p2_disc_n[2]
                              : inflight_p1_n[0] ? over_p2_disc_n[1] : over_p2_disc_n[0];
        assign credit_live[3] = inflight_p1_n[1] ? over_p2_disc_n[3]
                              : inflight_p1_n[0] ? over_p2_disc_n[2] : over_p2_disc_n[1];

        assign credit_keep[cmt] = p1_kill ? (pipe_p1_disc_b ? over_p2_disc_n[0] : over_p2_n[0])
                                : pipe_p1_disc_b ? credit_live[2] : credit_live[0];
        assign credit2_keep[cmt] = p1_kill ? (pipe_p1_disc_b ? over_p2_disc_n[1] : over_p2_n[1])
                                 : pipe_p1_disc_b ? credit_live[3] : credit_live[1];

        // Nothing of the hart left in flight
        assign credit_over[cmt] = free_n > {{(FREE_W - 1) {1'b0}}, 1'b1};
        assign credit2_over[cmt] = free_n > {{(FREE_W - 2) {1'b0}}, 2'd2};
      end

      // P3 override of the hart and the commit valids pick last
      assign p3_kill = pipe_p3_override & (pipe_hart_p3 == HART);
      assign credit_pick = p3_kill ? credit_over : credit_keep;
      assign credit2_pick = p3_kill ? credit2_over : credit2_keep;
      assign credit_d = pipe_cmt_valid[1] ? credit_pick[2]
                      : pipe_cmt_valid[0] ? credit_pick[1] : credit_pick[0];
      assign credit2_d = pipe_cmt_valid[1] ? credit2_pick[2]
                       : pipe_cmt_valid[0] ? credit2_pick[1] : credit2_pick[0];

      // Reset state, the whole queue free to hart 0 and nothing in flight
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          credit_q  <= (h == 0);
          credit2_q <= (h == 0);
        end else begin
          credit_q  <= credit_d;
          credit2_q <= credit2_d;
        end
      end

      assign credit_ok = credit_q;
      assign credit2_ok = credit2_q;

      // Eligibility
      assign other_park_ready = pipe_park_ready[AKB_HARTS-1-h];
      assign mode_ok = (h == 0) | ctl_two_hart;
      assign pipe_base_p0[h] = pc_valid_q & ~pipe_mode_apply & mode_ok & ~ctl_hart_hold
                             & ~pipe_park_valid[h]
                             & ~other_park_ready & (credit_ok | first_q) & ~hist_repairing[h];
      assign pipe_ready_p0[h] = pipe_base_p0[h] & ~ftq_rd_valid_rd[h];

      // Second block. A blank pair is the sequential pair of its A, and a
      // restart block goes alone.
      assign want_b = ~first_q & (pipe_blank_p0 | b_valid_q);
      assign pair = want_b & credit2_ok;
      assign pipe_pair_p0[h] = pair;
      assign pipe_credit2_p0[h] = credit2_ok;
      assign pipe_cause_all_p0[h*2+:2] = first_q ? AKB_BOUT_RESTART
                                       : want_b ? AKB_BOUT_CREDIT : cause_q;

      // Region successors, from the registers ahead of the late inputs
      assign a_plus1 = region_inc(a_q[PC_W-1:OFF_W]);
      assign a_plus2 = region_inc(a_plus1);
      assign a_plus3 = region_inc(a_plus2);
      assign b_plus1 = region_inc(b_q[PC_W-1:OFF_W]);
      assign b_plus2 = region_inc(b_plus1);

      assign pipe_a_all_p0[h*PC_W+:PC_W] = a_q;

      // Candidate pair of the hart for the L0 compares that run ahead of the
      // pick, straight from the PC registers. A blank pair issues another B,
      // but the L0 does not look up a blank pair, and the blank select here
      // missed the port budget.
      assign pipe_hart_pc_p0[h*2*PC_W+:2*PC_W] = {b_q, a_q};
      assign pipe_b_all_p0[h*PC_W+:PC_W] = pipe_blank_p0 ? {a_plus1, {OFF_W{1'b0}}} : b_q;
      assign pipe_seq_all_p0[h*2*REGION_W+:2*REGION_W] = {
        pipe_blank_p0 ? a_plus2 : b_plus1, a_plus1
      };

      // Key block, B when the pair holds B
      assign key_plus1 = ~pair ? a_plus1 : pipe_blank_p0 ? a_plus2 : b_plus1;
      assign key_plus2 = ~pair ? a_plus2 : pipe_blank_p0 ? a_plus3 : b_plus2;

      // L0 pair of A when A leaves B's path, else of the key block
      assign hit_a = pair ? l0_a_leave_p0 : l0_hit_p0[0];
      assign hit_b = pair & ~l0_a_leave_p0 & l0_hit_p0[1];
      assign key_hit = hit_a | hit_b;
      assign l0_c = ({PC_W{hit_a}} & l0_next_pc_p0[0+:PC_W])
                  | ({PC_W{hit_b}} & l0_next_pc_p0[PC_W+:PC_W]);
      assign l0_d = ({PC_W{hit_a}} & l0_an_pc_p0[0+:PC_W])
                  | ({PC_W{hit_b}} & l0_an_pc_p0[PC_W+:PC_W]);
      assign l0_d_valid = (hit_a & l0_an_valid_p0[0]) | (hit_b & l0_an_valid_p0[1]);

      assign pipe_key_plus1_p0[h*REGION_W+:REGION_W] = key_plus1;

      // PC register priority
      assign issue = pipe_issue_p0 & (pipe_pick_p0 == HART);
      assign load_rd = ftq_rd_valid_rd[h];
      assign load_p3 = ~load_rd & pipe_p3_override & (pipe_hart_p3 == HART);
      assign over_p1 = pipe_p1_override & (pipe_hart_p1 == HART);
      assign load_p1 = ~load_rd & ~load_p3 & over_p1;
      assign base_l0_a = ~load_rd & ~load_p3 & issue & hit_a;
      assign base_l0_b = ~load_rd & ~load_p3 & issue & hit_b;
      assign base_seq = ~load_rd & ~load_p3 & issue & ~key_hit;
      assign base_hold = ~load_rd & ~load_p3 & ~issue;

      // The L0 PCs and the P1 override are the latest inputs, so each meets
      // only its own select. B's PC ignores the overrides and redirects,
      // which clear its valid bit, to keep the checks out of its path.
      always @(*) begin
        a_base = ({PC_W{load_rd}} & ftq_rd_next_pc_rd[h*PC_W+:PC_W])
               | ({PC_W{load_p3}} & pipe_next_pc_p3)
               | ({PC_W{base_l0_a}} & l0_next_pc_p0[0+:PC_W])
               | ({PC_W{base_l0_b}} & l0_next_pc_p0[PC_W+:PC_W])
               | ({PC_W{base_seq}} & {key_plus1, {OFF_W{1'b0}}})
               | ({PC_W{base_hold}} & a_q);
        a_d = load_p1 ? pipe_next_pc_p1 : a_base;
        b_d = key_hit ? (issue ? l0_d : b_q) : (issue ? {key_plus2, {OFF_W{1'b0}}} : b_q);
      end

      // B-valid and cause are formed without the P1 override, which then
      // clears them at the last gate.
      always @(*) begin
        if (load_rd | load_p3) begin
          b_valid_base = 1'b0;
          cause_base   = AKB_BOUT_RESTART;
        end else if (issue & key_hit) begin
          b_valid_base = l0_d_valid & (l0_d[HALF_BIT] != l0_c[HALF_BIT]);
          cause_base   = l0_d_valid ? AKB_BOUT_HALF : AKB_BOUT_L0;
        end else if (issue) begin
          b_valid_base = 1'b1;
          cause_base   = AKB_BOUT_HALF;
        end else begin
          b_valid_base = b_valid_q;
          cause_base   = cause_q;
        end
      end

      assign b_valid_d = b_valid_base & ~over_p1;
      assign cause_d   = over_p1 ? AKB_BOUT_RESTART : cause_base;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          a_q        <= {PC_W{1'b0}};
          b_q        <= {PC_W{1'b0}};
          b_valid_q  <= 1'b0;
          cause_q    <= AKB_BOUT_RESTART;
          pc_valid_q <= 1'b0;
          first_q    <= 1'b0;
        end else begin
          a_q       <= a_d;
          b_q       <= b_d;
          b_valid_q <= b_valid_d;
          cause_q   <= cause_d;
          if (load_rd) begin
            pc_valid_q <= 1'b1;
            first_q    <= 1'b1;
          end else if (pipe_mode_apply) begin
            pc_valid_q <= 1'b0;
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
