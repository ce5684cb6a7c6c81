// ============================================================================
// akb_hist_replay.v
// Repair replay engine of one hart
// ============================================================================

module akb_hist_replay #(
    parameter integer RS_DEPTH      = 36,
    parameter integer SNAP_INTERVAL = 8
) (
    input wire clk,
    input wire rst_n,

    // Redirect of this hart
    input wire       hist_rd_valid,
    input wire       hist_rd_all,
    input wire [5:0] hist_rd_idx,
    input wire [5:0] hist_head_idx,

    // Bases
    output wire [6-$clog2(SNAP_INTERVAL)-1:0] hist_snap_sel,
    input  wire [      16+32+RS_DEPTH*22-1:0] hist_snap_in,
    input  wire [                  64*10-1:0] hist_snap_cnt_in,
    input  wire [      16+32+RS_DEPTH*22-1:0] hist_rep_in,
    input  wire [                  64*10-1:0] hist_rep_cnt_in,
    input  wire [      16+32+RS_DEPTH*22-1:0] hist_final_in,
    input  wire [                  64*10-1:0] hist_final_cnt_in,

    // Replay lanes, two to start and two to go on
    output wire [23:0] hist_lane_idx,
    input  wire [ 7:0] hist_lane_reach,
    input  wire [ 7:0] hist_lane_cond,
    input  wire [ 7:0] hist_lane_taken,
    input  wire [ 7:0] hist_lane_nb,
    input  wire [95:0] hist_lane_tag,
    input  wire [15:0] hist_lane_path,
    input  wire [ 7:0] hist_lane_lhit,
    input  wire [ 7:0] hist_lane_ldir,
    input  wire [47:0] hist_lane_lid,

    // Results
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

  localparam integer HST_W = AKB_GHIST_W + AKB_PATH_W + RS_DEPTH * AKB_RS_ENTRY_W;
  localparam integer CNT_ALL = AKB_LOOP_CNT_ALL;
  localparam integer IDX_W = AKB_FTQ_IDX_W;
  localparam integer SNAP_SHIFT = $clog2(SNAP_INTERVAL);
  localparam [IDX_W-1:0] GROUP_MASK = ~(SNAP_INTERVAL[IDX_W-1:0] - 1'b1);

  // ==========================================================================
  // Engine state
  // ==========================================================================

  reg              hist_replay_busy_q;
  reg  [IDX_W-1:0] hist_replay_next_q;
  reg  [IDX_W-1:0] hist_replay_last_q;

  // ==========================================================================
  // Base selection
  // ==========================================================================

  // The snapshot of the group is valid only while the group's first entry is
  // held. Once it has retired its index can be written again in the next lap,
  // so the replica is the base and replay starts at the head.
  wire             hist_start = hist_rd_valid & ~hist_rd_all;
  wire [IDX_W-1:0] hist_group = hist_rd_idx & GROUP_MASK;
  wire             hist_from_rep = (hist_group < hist_head_idx) & (hist_head_idx <= hist_rd_idx);
  wire [IDX_W-1:0] hist_first = hist_from_rep ? hist_head_idx : hist_group;

  assign hist_snap_sel = hist_rd_idx[IDX_W-1:SNAP_SHIFT];

  wire [HST_W-1:0] hist_start_base = hist_from_rep ? hist_rep_in : hist_snap_in;
  wire [CNT_ALL-1:0] hist_start_cnt = hist_from_rep ? hist_rep_cnt_in : hist_snap_cnt_in;
  wire [HST_W-1:0] hist_base = hist_start ? hist_start_base : hist_final_in;
  wire [CNT_ALL-1:0] hist_base_cnt = hist_start ? hist_start_cnt : hist_final_cnt_in;

  // ==========================================================================
  // Lanes
  // ==========================================================================

  // Both lane pairs are read every cycle, so the late redirect valid selects
  // between them after the record reads and not before.
  wire hist_replay = hist_start | hist_replay_busy_q;
  wire [IDX_W-1:0] hist_cur = hist_start ? hist_first : hist_replay_next_q;
  wire [IDX_W-1:0] hist_last = hist_start ? hist_rd_idx : hist_replay_last_q;
  wire [IDX_W:0] hist_cur_up = {1'b0, hist_cur} + 1'b1;
  wire hist_lane1_ok = (hist_cur_up <= {1'b0, hist_last});
  wire hist_done = hist_replay & ~(hist_cur_up < {1'b0, hist_last});

  wire [IDX_W-1:0] hist_first_up = hist_first + 1'b1;
  wire [IDX_W-1:0] hist_next_up = hist_replay_next_q + 1'b1;

  assign hist_lane_idx = {hist_next_up, hist_replay_next_q, hist_first_up, hist_first};

  wire [3:0] hist_lane_on = {{2{hist_lane1_ok}}, 2'b11};
  wire [3:0] hist_reach = (hist_start ? hist_lane_reach[3:0] : hist_lane_reach[7:4]) & hist_lane_on;
  wire [3:0] hist_cond = hist_start ? hist_lane_cond[3:0] : hist_lane_cond[7:4];
  wire [3:0] hist_taken = hist_start ? hist_lane_taken[3:0] : hist_lane_taken[7:4];
  wire [3:0] hist_nb = hist_start ? hist_lane_nb[3:0] : hist_lane_nb[7:4];
  wire [47:0] hist_tag = hist_start ? hist_lane_tag[47:0] : hist_lane_tag[95:48];
  wire [7:0] hist_path = hist_start ? hist_lane_path[7:0] : hist_lane_path[15:8];
  wire [3:0] hist_lhit = hist_start ? hist_lane_lhit[3:0] : hist_lane_lhit[7:4];
  wire [3:0] hist_ldir = hist_start ? hist_lane_ldir[3:0] : hist_lane_ldir[7:4];
  wire [23:0] hist_lid = hist_start ? hist_lane_lid[23:0] : hist_lane_lid[47:24];

  // ==========================================================================
  // Update
  // ==========================================================================

  akb_hist_update #(
      .RS_DEPTH(RS_DEPTH),
      .SLOTS   (4)
  ) u_update (
      .hist_in        (hist_base),
      .hist_slot_reach(hist_reach),
      .hist_slot_cond (hist_cond),
      .hist_slot_taken(hist_taken),
      .hist_slot_nb   (hist_nb),
      .hist_slot_tag  (hist_tag),
      .hist_slot_path (hist_path),
      .hist_out       (hist_final_out)
  );

  akb_hist_loop #(
      .SLOTS(4)
  ) u_loop (
      .hist_cnt_in   (hist_base_cnt),
      .hist_slot_hit (hist_reach & hist_lhit),
      .hist_slot_id  (hist_lid),
      .hist_slot_cont(~(hist_taken ^ hist_ldir)),
      .hist_cnt_out  (hist_final_cnt_out)
  );

  assign hist_final_we = hist_replay;
  assign hist_spec_we  = hist_done;
  assign hist_busy     = hist_replay_busy_q;

  // ==========================================================================
  // Engine registers
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_replay_busy_q <= 1'b0;
      hist_replay_next_q <= {IDX_W{1'b0}};
      hist_replay_last_q <= {IDX_W{1'b0}};
    end else begin
      if (hist_rd_valid & hist_rd_all) begin
        hist_replay_busy_q <= 1'b0;
      end else if (hist_replay) begin
        hist_replay_busy_q <= ~hist_done;
        hist_replay_next_q <= hist_cur_up[IDX_W-1:0] + 1'b1;
        hist_replay_last_q <= hist_last;
      end
    end
  end

endmodule
