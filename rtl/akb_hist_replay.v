// =============================================================================
// akb_hist_replay.v
// Repair replay engine of one hart
// =============================================================================

module akb_hist_replay #(
    parameter integer FTQ_DEPTH     = 48,
    parameter integer RS_DEPTH      = 36,
    parameter integer SNAP_INTERVAL = 8
) (
    input wire clk,
    input wire rst_n,

    // Redirect of this hart, its head and this cycle's retire lanes of the
    // hart with lane 1's index
    input wire       hist_rd_valid,
    input wire       hist_rd_all,
    input wire [5:0] hist_rd_idx,
    input wire [5:0] hist_head,
    input wire [1:0] hist_rt_own,
    input wire [5:0] hist_rt_idx1,

    // Bases, the snapshot read by the redirect's group and the replica after
    // this cycle's retire
    input wire [16+32+RS_DEPTH*22-1:0] hist_snap_in,
    input wire [            64*10-1:0] hist_snap_cnt_in,
    input wire [16+32+RS_DEPTH*22-1:0] hist_rep_in,
    input wire [            64*10-1:0] hist_rep_cnt_in,
    input wire [16+32+RS_DEPTH*22-1:0] hist_final_in,
    input wire [            64*10-1:0] hist_final_cnt_in,

    // Replay lanes, read one cycle ahead by one-hot entry selects
    output wire [2*FTQ_DEPTH-1:0] hist_fetch_hot,
    input wire [3:0] hist_lane_reach,
    input wire [3:0] hist_lane_cond,
    input wire [3:0] hist_lane_taken,
    input wire [3:0] hist_lane_nb,
    input wire [47:0] hist_lane_tag,
    input wire [7:0] hist_lane_path,
    input wire [3:0] hist_lane_lhit,
    input wire [3:0] hist_lane_ldir,
    input wire [23:0] hist_lane_lid,

    // Results
    output wire                         hist_flush,
    output wire                         hist_base_we,
    output wire [16+32+RS_DEPTH*22-1:0] hist_base_out,
    output wire [            64*10-1:0] hist_base_cnt_out,
    output wire                         hist_final_we,
    output wire [16+32+RS_DEPTH*22-1:0] hist_final_out,
    output wire [            64*10-1:0] hist_final_cnt_out,
    output wire                         hist_spec_we,
    output wire                         hist_busy
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "akb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam integer IDX_W = AKB_FTQ_IDX_W;
  localparam [IDX_W-1:0] GROUP_MASK = ~(SNAP_INTERVAL[IDX_W-1:0] - 1'b1);

  // ==========================================================================
  // Engine state
  // ==========================================================================

  reg hist_replay_flush_q;
  reg hist_replay_busy_q;
  reg hist_replay_wait_q;
  reg [IDX_W-1:0] hist_replay_next_q;
  reg [IDX_W-1:0] hist_replay_last_q;

  // ==========================================================================
  // Base rule
  // ==========================================================================

  // The base is loaded into H_final in the accepting cycle, so that replay
  // steps always start from H_final and no base select sits in front of the
  // four branch updates. The rule must hold for the head of the next cycle,
  // which the reference takes, so the replica is taken after this cycle's
  // retire. The head comes in unwrapped, because a wrapped head lies at or
  // below the group start and fails the rule either way.
  //
  // The snapshot of the group is valid only while the group's first entry is
  // held. Once it has retired its index can be written again in the next lap,
  // so the replica is the base and replay starts at the head.
  //
  // The head after the retire is one of three values, and the rule is
  // evaluated for each of them, because the retire lanes and the redirect
  // index both arrive late. With two lanes the head follows lane 1's index,
  // which has already wrapped within the half when lane 0 took the half's
  // last entry.
  wire [IDX_W-1:0] hist_group = hist_rd_idx & GROUP_MASK;
  wire [3*(IDX_W+1)-1:0] hist_head_cand = {
    {1'b0, hist_rt_idx1} + 7'd1, {1'b0, hist_head} + 7'd1, {1'b0, hist_head}
  };
  wire [2:0] hist_head_sel = {hist_rt_own[1], hist_rt_own[0] & ~hist_rt_own[1], ~hist_rt_own[0]};

  reg [IDX_W-1:0] hist_head_next;
  reg hist_from_rep;
  reg [FTQ_DEPTH-1:0] hist_head_hot;
  integer cand;
  integer hot_entry;

  always @(*) begin
    hist_head_next = {IDX_W{1'b0}};
    hist_from_rep  = 1'b0;
    hist_head_hot  = {FTQ_DEPTH{1'b0}};
    for (cand = 0; cand < 3; cand = cand + 1) begin
      if (hist_head_sel[cand]) begin
        hist_head_next = hist_head_cand[cand*(IDX_W+1)+:IDX_W];
      end
      hist_from_rep = hist_from_rep | (hist_head_sel[cand]
          & ({1'b0, hist_group} < hist_head_cand[cand*(IDX_W+1)+:IDX_W+1])
          & (hist_head_cand[cand*(IDX_W+1)+:IDX_W+1] <= {1'b0, hist_rd_idx}));
      for (hot_entry = 0; hot_entry < FTQ_DEPTH; hot_entry = hot_entry + 1) begin
        hist_head_hot[hot_entry] = hist_head_hot[hot_entry] | (hist_head_sel[cand]
            & ({{(31 - IDX_W) {1'b0}}, hist_head_cand[cand*(IDX_W+1)+:IDX_W+1]} == hot_entry));
      end
    end
  end

  wire [IDX_W-1:0] hist_first = hist_from_rep ? hist_head_next : hist_group;

  assign hist_base_we      = hist_rd_valid & ~hist_rd_all;
  assign hist_base_out     = hist_from_rep ? hist_rep_in : hist_snap_in;
  assign hist_base_cnt_out = hist_from_rep ? hist_rep_cnt_in : hist_snap_cnt_in;

  // ==========================================================================
  // Lanes
  // ==========================================================================

  wire [IDX_W-1:0] hist_next_up = hist_replay_next_q + 1'b1;
  wire hist_lane1_ok = (hist_next_up <= hist_replay_last_q);
  wire hist_done = ~(hist_next_up < hist_replay_last_q);

  // Lane pair of the next step
  wire [IDX_W-1:0] hist_step_idx = hist_replay_busy_q ? hist_next_up + 1'b1 : hist_replay_next_q;
  wire [IDX_W-1:0] hist_next_d = hist_rd_valid ? hist_first : hist_step_idx;

  // The same index one-hot, decoded from its sources ahead of the late
  // selects. Lane 1 reads the entry after lane 0, and nothing past the last.
  reg [FTQ_DEPTH-1:0] hist_group_hot;
  reg [FTQ_DEPTH-1:0] hist_step_hot;

  always @(*) begin
    for (hot_entry = 0; hot_entry < FTQ_DEPTH; hot_entry = hot_entry + 1) begin
      hist_group_hot[hot_entry] = ({{(32 - IDX_W) {1'b0}}, hist_group} == hot_entry);
      hist_step_hot[hot_entry]  = ({{(32 - IDX_W) {1'b0}}, hist_step_idx} == hot_entry);
    end
  end

  wire [FTQ_DEPTH-1:0] hist_first_hot = hist_from_rep ? hist_head_hot : hist_group_hot;
  wire [FTQ_DEPTH-1:0] hist_lane0_hot = hist_rd_valid ? hist_first_hot : hist_step_hot;

  assign hist_fetch_hot = {hist_lane0_hot[FTQ_DEPTH-2:0], 1'b0, hist_lane0_hot};

  // A step follows the next one when more than two entries remain after it
  wire hist_wait_start = ~hist_rd_all & ({1'b0, hist_first} + 7'd2 <= {1'b0, hist_rd_idx});
  wire hist_wait_more = hist_replay_busy_q & ({1'b0, hist_next_up} + 7'd2 < {1'b0, hist_replay_last_q});

  wire [3:0] hist_reach = hist_lane_reach & {{2{hist_lane1_ok}}, 2'b11};

  // ==========================================================================
  // Update
  // ==========================================================================

  akb_hist_update #(
      .RS_DEPTH(RS_DEPTH),
      .SLOTS   (4)
  ) u_update (
      .hist_in        (hist_final_in),
      .hist_slot_reach(hist_reach),
      .hist_slot_cond (hist_lane_cond),
      .hist_slot_taken(hist_lane_taken),
      .hist_slot_nb   (hist_lane_nb),
      .hist_slot_tag  (hist_lane_tag),
      .hist_slot_path (hist_lane_path),
      .hist_out       (hist_final_out)
  );

  akb_hist_loop #(
      .SLOTS(4)
  ) u_loop (
      .hist_cnt_in   (hist_final_cnt_in),
      .hist_slot_hit  (hist_lane_lhit),
      .hist_slot_reach(hist_reach),
      .hist_slot_id  (hist_lane_lid),
      .hist_slot_cont(~(hist_lane_taken ^ hist_lane_ldir)),
      .hist_cnt_out  (hist_final_cnt_out)
  );

  assign hist_flush    = hist_replay_flush_q;
  assign hist_final_we = hist_replay_busy_q;
  assign hist_spec_we  = hist_replay_busy_q & hist_done;

  // The hart may issue in the cycle of its last step, because the step loads
  // H_spec before the new block reaches P1 and P0 reads no history. The
  // flush-all's load counts as a last step.
  assign hist_busy = hist_replay_wait_q;

  // ==========================================================================
  // Engine registers
  // ==========================================================================

  // A step of a repair that an accepted redirect restarts still runs in the
  // accepting cycle, and the base load of the new one takes priority.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_replay_flush_q <= 1'b0;
      hist_replay_busy_q  <= 1'b0;
      hist_replay_wait_q  <= 1'b0;
      hist_replay_next_q  <= {IDX_W{1'b0}};
      hist_replay_last_q  <= {IDX_W{1'b0}};
    end else begin
      hist_replay_flush_q <= hist_rd_valid & hist_rd_all;
      hist_replay_next_q  <= hist_next_d;
      hist_replay_wait_q  <= hist_rd_valid ? hist_wait_start : hist_wait_more;
      if (hist_rd_valid) begin
        hist_replay_busy_q <= ~hist_rd_all;
        hist_replay_last_q <= hist_rd_idx;
      end else if (hist_replay_busy_q) begin
        hist_replay_busy_q <= ~hist_done;
      end
    end
  end

endmodule
