// =============================================================================
// akb_hist.v
// Per-hart histories, snapshots, replica and repair
// =============================================================================

module akb_hist #(
    parameter integer FTQ_DEPTH     = 48,
    parameter integer RS_DEPTH      = 36,
    parameter integer SNAP_INTERVAL = 8
) (
    input wire clk,
    input wire rst_n,

    // Control
    input wire [31:0] ctl_key0,
    input wire [31:0] ctl_key1,

    // P1 pair
    input wire [ 1:0] pipe_valid_p1,
    input wire        pipe_hart_p1,
    input wire [93:0] pipe_pc_p1,
    input wire        pipe_blank_p1,
    input wire [ 3:0] pipe_slot_valid_p1,
    input wire [15:0] pipe_slot_off_p1,
    input wire [11:0] pipe_slot_type_p1,
    input wire [ 3:0] pipe_reach_p1,
    input wire [ 3:0] pipe_taken_p1,
    input wire        pipe_p1_disc_b,
    input wire [ 7:0] bfn_status_p1,

    // P2 loop entries
    input wire [23:0] loop_id_p2,

    // P3 pair and commit bus, of which only the history fields are read
    input wire         pipe_hart_p3,
    input wire         pipe_p3_override,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [683:0] pipe_blk_p3,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [  1:0] pipe_park_valid,
    input wire [  1:0] pipe_park_load,
    input wire [  1:0] pipe_cmt_valid,
    input wire         pipe_cmt_hart,
    input wire [ 11:0] pipe_cmt_idx,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [683:0] pipe_cmt_entry,
    /* verilator lint_on UNUSEDSIGNAL */

    // FTQ head and redirect
    input wire [11:0] ftq_head_idx,
    input wire [ 1:0] ftq_rd_valid_rd,
    input wire [ 1:0] ftq_rd_all_rd,
    input wire [11:0] ftq_rd_idx_rd,
    input wire [ 7:0] ftq_rd_off_rd,
    input wire [ 1:0] ftq_rd_taken_rd,
    input wire [ 5:0] ftq_rd_type_rd,

    // Retire lanes
    input wire [  1:0] ftq_rt_valid,
    input wire         ftq_rt_hart,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ 11:0] ftq_rt_idx,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [  7:0] ftq_rt_outcome,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [683:0] ftq_rt_entry,
    /* verilator lint_on UNUSEDSIGNAL */

    // P1 outputs, history before the pair
    output wire [RS_DEPTH*8-1:0] hist_w1d_row_p1,
    output wire [  RS_DEPTH-1:0] hist_rs_valid_p1,
    output wire [  RS_DEPTH-1:0] hist_rs_out_p1,
    output wire [          10:0] hist_ghist_p1,
    output wire [          31:0] hist_path_p1,
    output wire [          15:0] hist_sc_short_p1,
    output wire [          15:0] hist_sc_long_p1,

    // P2 and repair outputs
    output wire [39:0] hist_loop_cnt_p2,
    output wire [ 1:0] hist_repairing,

    // Retire outputs, replica before the lane 0 block
    output wire [RS_DEPTH*8-1:0] hist_w1d_row_rt,
    output wire [  RS_DEPTH-1:0] hist_rs_valid_rt,
    output wire [  RS_DEPTH-1:0] hist_rs_out_rt,
    output wire [          10:0] hist_ghist_rt,
    output wire [          31:0] hist_path_rt,
    output wire [          39:0] hist_loop_cnt_rt,
    output wire [          15:0] hist_sc_short_rt,
    output wire [          15:0] hist_sc_long_rt,

    output wire [25:0] hist_events
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "akb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  // Hash functions take whole PCs and use part of them
  /* verilator lint_off UNUSEDSIGNAL */
  `include "akb_hash.vh"
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam integer HST_W = AKB_GHIST_W + AKB_PATH_W + RS_DEPTH * AKB_RS_ENTRY_W;
  localparam integer CNT_ALL = AKB_LOOP_CNT_ALL;
  localparam integer CNT_W = AKB_LOOP_CNT_W;
  localparam integer ID_W = AKB_LOOP_ID_W;
  localparam integer PC_W = AKB_PC_W;
  localparam integer IDX_W = AKB_FTQ_IDX_W;
  localparam integer TAG_W = AKB_RS_TAG_W;
  localparam integer CE_W = AKB_CE_W;
  localparam integer PAIR_SLOTS = AKB_LANES * AKB_SLOTS;

  // Commit entry sources decoded below, two lanes each
  localparam integer SRC_P3 = 0;
  localparam integer SRC_CMT = 1;
  localparam integer SRC_RT = 2;

  // ==========================================================================
  // State
  // ==========================================================================

  reg [AKB_HARTS*HST_W-1:0] hist_spec_q;
  reg [AKB_HARTS*HST_W-1:0] hist_final_q;
  reg [AKB_HARTS*HST_W-1:0] hist_rep_q;
  reg [AKB_HARTS*CNT_ALL-1:0] hist_final_cnt_q;
  reg [AKB_HARTS*CNT_ALL-1:0] hist_rep_cnt_q;

  // ==========================================================================
  // Key copies
  // ==========================================================================

  // Every row hashes registered copies of the keys, so that no path runs
  // from the key inputs to an output, whose hold at BC failed. A key changes
  // only at the end of a drain, so no non-blank block and no retire of one
  // meets a stale copy, which the checker asserts.
  reg [AKB_KEY_W-1:0] hist_key0_q;
  reg [AKB_KEY_W-1:0] hist_key1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_key0_q <= {AKB_KEY_W{1'b0}};
      hist_key1_q <= {AKB_KEY_W{1'b0}};
    end else begin
      hist_key0_q <= ctl_key0;
      hist_key1_q <= ctl_key1;
    end
  end

  // ==========================================================================
  // P1 update and hashes
  // ==========================================================================

  wire [HST_W-1:0] hist_spec_p1 = pipe_hart_p1 ? hist_spec_q[HST_W+:HST_W] : hist_spec_q[0+:HST_W];
  wire [31:0] hist_key_p1 = pipe_hart_p1 ? hist_key1_q : hist_key0_q;

  wire [PAIR_SLOTS-1:0] hist_reach_p1 = pipe_slot_valid_p1 & pipe_reach_p1
      & {{2{pipe_valid_p1[1]}}, {2{pipe_valid_p1[0]}}};
  wire [PAIR_SLOTS-1:0] hist_cond_p1;
  wire [PAIR_SLOTS-1:0] hist_nb_p1;
  wire [PAIR_SLOTS*TAG_W-1:0] hist_tag_p1;
  wire [PAIR_SLOTS*2-1:0] hist_pbits_p1;
  wire [HST_W-1:0] hist_spec_pair_p1;
  wire [HST_W-1:0] hist_spec_a_p1;

  genvar slot;
  generate
    for (slot = 0; slot < PAIR_SLOTS; slot = slot + 1) begin : g_slot_p1
      localparam integer LANE = slot / AKB_SLOTS;
      wire [PC_W-1:0] hist_slot_pc = {
        pipe_pc_p1[LANE*PC_W+AKB_OFF_W+:PC_W-AKB_OFF_W], pipe_slot_off_p1[slot*4+:4]
      };
      assign hist_cond_p1[slot] = (pipe_slot_type_p1[slot*3+:3] == AKB_BR_COND);
      assign hist_nb_p1[slot] = (bfn_status_p1[slot*2+:2] == AKB_ST_NON_BIASED);
      assign hist_tag_p1[slot*TAG_W+:TAG_W] = akb_rs_tag(hist_slot_pc);
      assign hist_pbits_p1[slot*2+:2] = akb_path_bits(hist_slot_pc);
    end
  endgenerate

  // The late P1 directions reach all four updates at once. The P1 override
  // at A comes later still, from a compare of A's next PC, so it picks
  // between the pair's result and A's alone.
  akb_hist_update #(
      .RS_DEPTH(RS_DEPTH),
      .SLOTS   (PAIR_SLOTS)
  ) u_update_p1 (
      .hist_in        (hist_spec_p1),
      .hist_slot_reach(hist_reach_p1),
      .hist_slot_cond (hist_cond_p1),
      .hist_slot_taken(pipe_taken_p1),
      .hist_slot_nb   (hist_nb_p1),
      .hist_slot_tag  (hist_tag_p1),
      .hist_slot_path (hist_pbits_p1),
      .hist_out       (hist_spec_pair_p1)
  );

  akb_hist_update #(
      .RS_DEPTH(RS_DEPTH),
      .SLOTS   (AKB_SLOTS)
  ) u_update_a_p1 (
      .hist_in        (hist_spec_p1),
      .hist_slot_reach(hist_reach_p1[0+:2]),
      .hist_slot_cond (hist_cond_p1[0+:2]),
      .hist_slot_taken(pipe_taken_p1[0+:2]),
      .hist_slot_nb   (hist_nb_p1[0+:2]),
      .hist_slot_tag  (hist_tag_p1[0+:2*TAG_W]),
      .hist_slot_path (hist_pbits_p1[0+:4]),
      .hist_out       (hist_spec_a_p1)
  );

  wire [HST_W-1:0] hist_spec_upd_p1 = pipe_p1_disc_b ? hist_spec_a_p1 : hist_spec_pair_p1;

  // Rows of A, whose word the pair shares
  akb_hist_hash #(
      .RS_DEPTH(RS_DEPTH)
  ) u_hash_p1 (
      .hist_in      (hist_spec_p1),
      .hist_pc      (pipe_pc_p1[0+:PC_W]),
      .hist_key     (hist_key_p1),
      .hist_hart    (pipe_hart_p1),
      .hist_w1d_row (hist_w1d_row_p1),
      .hist_rs_valid(hist_rs_valid_p1),
      .hist_rs_out  (hist_rs_out_p1),
      .hist_ghist   (hist_ghist_p1),
      .hist_path    (hist_path_p1)
  );

  // ==========================================================================
  // Corrector rows
  // ==========================================================================

  // B's rows take the history after A's P1 update
  akb_hist_sc u_sc_p1 (
      .hist_ghist   (hist_spec_p1[AKB_HST_GHIST_LSB+:AKB_GHIST_W]),
      .hist_path    (hist_spec_p1[AKB_HST_PATH_LSB+:AKB_PATH_W]),
      .hist_a_reach (hist_reach_p1[0+:2]),
      .hist_a_cond  (hist_cond_p1[0+:2]),
      .hist_a_taken (pipe_taken_p1[0+:2]),
      .hist_a_pbits (hist_pbits_p1[0+:4]),
      .hist_pc      (pipe_pc_p1),
      .hist_key     (hist_key_p1),
      .hist_hart    (pipe_hart_p1),
      .hist_sc_short(hist_sc_short_p1),
      .hist_sc_long (hist_sc_long_p1)
  );

  // ==========================================================================
  // Commit entry decode
  // ==========================================================================

  // Each source reads its own subset of the fields
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3*PAIR_SLOTS-1:0] hist_ce_valid;
  wire [3*PAIR_SLOTS-1:0] hist_ce_reach;
  wire [3*PAIR_SLOTS-1:0] hist_ce_taken;
  wire [3*PAIR_SLOTS-1:0] hist_ce_cond;
  wire [3*PAIR_SLOTS*2-1:0] hist_ce_stat;
  wire [3*PAIR_SLOTS-1:0] hist_ce_nb;
  wire [3*PAIR_SLOTS*4-1:0] hist_ce_off;
  wire [3*PAIR_SLOTS*TAG_W-1:0] hist_ce_tag;
  wire [3*PAIR_SLOTS*2-1:0] hist_ce_pbits;
  wire [3*PAIR_SLOTS-1:0] hist_ce_lhit;
  wire [3*PAIR_SLOTS-1:0] hist_ce_ldir;
  wire [3*PAIR_SLOTS*ID_W-1:0] hist_ce_lid;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar src;
  genvar lane;
  generate
    for (src = 0; src < 3; src = src + 1) begin : g_ce
      for (lane = 0; lane < AKB_LANES; lane = lane + 1) begin : g_lane
        localparam integer OUT = src * PAIR_SLOTS + lane * AKB_SLOTS;
        wire [CE_W-1:0] hist_entry = (src == SRC_P3) ? pipe_blk_p3[lane*CE_W+:CE_W] :
            ((src == SRC_CMT) ? pipe_cmt_entry[lane*CE_W+:CE_W] : ftq_rt_entry[lane*CE_W+:CE_W]);

        akb_hist_entry u_entry (
            .hist_entry(hist_entry),
            .hist_valid(hist_ce_valid[OUT+:2]),
            .hist_reach(hist_ce_reach[OUT+:2]),
            .hist_taken(hist_ce_taken[OUT+:2]),
            .hist_cond (hist_ce_cond[OUT+:2]),
            .hist_stat (hist_ce_stat[OUT*2+:4]),
            .hist_nb   (hist_ce_nb[OUT+:2]),
            .hist_off  (hist_ce_off[OUT*4+:8]),
            .hist_tag  (hist_ce_tag[OUT*TAG_W+:2*TAG_W]),
            .hist_path (hist_ce_pbits[OUT*2+:4]),
            .hist_lhit (hist_ce_lhit[OUT+:2]),
            .hist_ldir (hist_ce_ldir[OUT+:2]),
            .hist_lid  (hist_ce_lid[OUT*ID_W+:2*ID_W])
        );
      end
    end
  endgenerate

  // ==========================================================================
  // P3 override
  // ==========================================================================

  // B enters when it commits with A. A P3 block that parks commits nothing,
  // but it is a restart block and so A alone. The commit valid is late, so
  // it picks between the pair's result and A's alone.
  wire hist_b_ovr_p3 = pipe_cmt_valid[1] & (pipe_cmt_hart == pipe_hart_p3);
  wire [PAIR_SLOTS-1:0] hist_reach_p3 = hist_ce_valid[SRC_P3*PAIR_SLOTS+:PAIR_SLOTS]
      & hist_ce_reach[SRC_P3*PAIR_SLOTS+:PAIR_SLOTS];

  wire [HST_W-1:0] hist_final_p3 = pipe_hart_p3 ? hist_final_q[HST_W+:HST_W] : hist_final_q[0+:HST_W];
  wire [HST_W-1:0] hist_spec_pair_p3;
  wire [HST_W-1:0] hist_spec_a_p3;

  akb_hist_update #(
      .RS_DEPTH(RS_DEPTH),
      .SLOTS   (PAIR_SLOTS)
  ) u_update_p3 (
      .hist_in        (hist_final_p3),
      .hist_slot_reach(hist_reach_p3),
      .hist_slot_cond (hist_ce_cond[SRC_P3*PAIR_SLOTS+:PAIR_SLOTS]),
      .hist_slot_taken(hist_ce_taken[SRC_P3*PAIR_SLOTS+:PAIR_SLOTS]),
      .hist_slot_nb   (hist_ce_nb[SRC_P3*PAIR_SLOTS+:PAIR_SLOTS]),
      .hist_slot_tag  (hist_ce_tag[SRC_P3*PAIR_SLOTS*TAG_W+:PAIR_SLOTS*TAG_W]),
      .hist_slot_path (hist_ce_pbits[SRC_P3*PAIR_SLOTS*2+:PAIR_SLOTS*2]),
      .hist_out       (hist_spec_pair_p3)
  );

  akb_hist_update #(
      .RS_DEPTH(RS_DEPTH),
      .SLOTS   (AKB_SLOTS)
  ) u_update_a_p3 (
      .hist_in        (hist_final_p3),
      .hist_slot_reach(hist_reach_p3[0+:2]),
      .hist_slot_cond (hist_ce_cond[SRC_P3*PAIR_SLOTS+:2]),
      .hist_slot_taken(hist_ce_taken[SRC_P3*PAIR_SLOTS+:2]),
      .hist_slot_nb   (hist_ce_nb[SRC_P3*PAIR_SLOTS+:2]),
      .hist_slot_tag  (hist_ce_tag[SRC_P3*PAIR_SLOTS*TAG_W+:2*TAG_W]),
      .hist_slot_path (hist_ce_pbits[SRC_P3*PAIR_SLOTS*2+:4]),
      .hist_out       (hist_spec_a_p3)
  );

  wire [HST_W-1:0] hist_spec_ovr_p3 = hist_b_ovr_p3 ? hist_spec_pair_p3 : hist_spec_a_p3;

  // ==========================================================================
  // P2 loop counts
  // ==========================================================================

  // H_final as it stands in the P2 cycle. The P2 hart is kept here, so that
  // the hart select is done before the late entry ids arrive.
  reg hist_hart_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_hart_p2 <= 1'b0;
    end else begin
      hist_hart_p2 <= pipe_hart_p1;
    end
  end

  wire [CNT_ALL-1:0] hist_final_cnt_p2 = hist_hart_p2 ?
      hist_final_cnt_q[CNT_ALL+:CNT_ALL] : hist_final_cnt_q[0+:CNT_ALL];

  generate
    for (slot = 0; slot < PAIR_SLOTS; slot = slot + 1) begin : g_cnt_p2
      assign hist_loop_cnt_p2[slot*CNT_W+:CNT_W] =
          hist_final_cnt_p2[loop_id_p2[slot*ID_W+:ID_W]*CNT_W+:CNT_W];
    end
  endgenerate

  // ==========================================================================
  // Retire update of the replica
  // ==========================================================================

  wire [HST_W-1:0] hist_rep_rt = ftq_rt_hart ? hist_rep_q[HST_W+:HST_W] : hist_rep_q[0+:HST_W];
  wire [CNT_ALL-1:0] hist_rep_cnt_rt = ftq_rt_hart ?
      hist_rep_cnt_q[CNT_ALL+:CNT_ALL] : hist_rep_cnt_q[0+:CNT_ALL];
  wire [31:0] hist_key_rt = ftq_rt_hart ? hist_key1_q : hist_key0_q;

  // Retire outcomes are the directions, and only resolved branches take part
  wire [PAIR_SLOTS-1:0] hist_reach_rt;
  wire [PAIR_SLOTS-1:0] hist_taken_rt;
  generate
    for (slot = 0; slot < PAIR_SLOTS; slot = slot + 1) begin : g_slot_rt
      wire [1:0] hist_outcome = ftq_rt_outcome[slot*2+:2];
      assign hist_reach_rt[slot] = ftq_rt_valid[slot/AKB_SLOTS] & hist_ce_valid[SRC_RT*PAIR_SLOTS+slot]
          & ((hist_outcome == AKB_OUT_NOT_TAKEN) | (hist_outcome == AKB_OUT_TAKEN));
      assign hist_taken_rt[slot] = (hist_outcome == AKB_OUT_TAKEN);
    end
  endgenerate

  akb_hist_hash #(
      .RS_DEPTH(RS_DEPTH)
  ) u_hash_rt (
      .hist_in      (hist_rep_rt),
      .hist_pc      (ftq_rt_entry[AKB_CE_PC_LSB+:PC_W]),
      .hist_key     (hist_key_rt),
      .hist_hart    (ftq_rt_hart),
      .hist_w1d_row (hist_w1d_row_rt),
      .hist_rs_valid(hist_rs_valid_rt),
      .hist_rs_out  (hist_rs_out_rt),
      .hist_ghist   (hist_ghist_rt),
      .hist_path    (hist_path_rt)
  );

  // Lane 1 rows take the replica after lane 0's update
  akb_hist_sc u_sc_rt (
      .hist_ghist   (hist_rep_rt[AKB_HST_GHIST_LSB+:AKB_GHIST_W]),
      .hist_path    (hist_rep_rt[AKB_HST_PATH_LSB+:AKB_PATH_W]),
      .hist_a_reach (hist_reach_rt[0+:2]),
      .hist_a_cond  (hist_ce_cond[SRC_RT*PAIR_SLOTS+:2]),
      .hist_a_taken (hist_taken_rt[0+:2]),
      .hist_a_pbits (hist_ce_pbits[SRC_RT*PAIR_SLOTS*2+:4]),
      .hist_pc      ({ftq_rt_entry[CE_W+AKB_CE_PC_LSB+:PC_W], ftq_rt_entry[AKB_CE_PC_LSB+:PC_W]}),
      .hist_key     (hist_key_rt),
      .hist_hart    (ftq_rt_hart),
      .hist_sc_short(hist_sc_short_rt),
      .hist_sc_long (hist_sc_long_rt)
  );

  generate
    for (slot = 0; slot < PAIR_SLOTS; slot = slot + 1) begin : g_cnt_rt
      assign hist_loop_cnt_rt[slot*CNT_W+:CNT_W] =
          hist_rep_cnt_rt[hist_ce_lid[(SRC_RT*PAIR_SLOTS+slot)*ID_W+:ID_W]*CNT_W+:CNT_W];
    end
  endgenerate

  // ==========================================================================
  // Replay records
  // ==========================================================================

  wire [1:0] hist_fix_en = ftq_rd_valid_rd & ~ftq_rd_all_rd;
  wire [1:0] hist_fix_branch = {
    ftq_rd_type_rd[5:3] != AKB_RD_FLUSH, ftq_rd_type_rd[2:0] != AKB_RD_FLUSH
  };

  wire [4*FTQ_DEPTH-1:0] hist_fetch_hot;
  wire [7:0] hist_fetch_reach;
  wire [7:0] hist_fetch_cond;
  wire [7:0] hist_fetch_taken;
  wire [7:0] hist_fetch_nb;
  wire [95:0] hist_fetch_tag;
  wire [15:0] hist_fetch_path;
  wire [7:0] hist_fetch_lhit;
  wire [7:0] hist_fetch_ldir;
  wire [47:0] hist_fetch_lid;

  akb_hist_rec #(
      .FTQ_DEPTH(FTQ_DEPTH)
  ) u_rec (
      .clk            (clk),
      .hist_wr_en     (pipe_cmt_valid),
      .hist_wr_idx    (pipe_cmt_idx),
      .hist_wr_valid  (hist_ce_valid[SRC_CMT*PAIR_SLOTS+:PAIR_SLOTS]),
      .hist_wr_reach  (hist_ce_reach[SRC_CMT*PAIR_SLOTS+:PAIR_SLOTS]),
      .hist_wr_cond   (hist_ce_cond[SRC_CMT*PAIR_SLOTS+:PAIR_SLOTS]),
      .hist_wr_taken  (hist_ce_taken[SRC_CMT*PAIR_SLOTS+:PAIR_SLOTS]),
      .hist_wr_stat   (hist_ce_stat[SRC_CMT*PAIR_SLOTS*2+:PAIR_SLOTS*2]),
      .hist_wr_off    (hist_ce_off[SRC_CMT*PAIR_SLOTS*4+:PAIR_SLOTS*4]),
      .hist_wr_tag    (hist_ce_tag[SRC_CMT*PAIR_SLOTS*TAG_W+:PAIR_SLOTS*TAG_W]),
      .hist_wr_lhit   (hist_ce_lhit[SRC_CMT*PAIR_SLOTS+:PAIR_SLOTS]),
      .hist_wr_ldir   (hist_ce_ldir[SRC_CMT*PAIR_SLOTS+:PAIR_SLOTS]),
      .hist_wr_lid    (hist_ce_lid[SRC_CMT*PAIR_SLOTS*ID_W+:PAIR_SLOTS*ID_W]),
      .hist_fix_en    (hist_fix_en),
      .hist_fix_idx   (ftq_rd_idx_rd),
      .hist_fix_off   (ftq_rd_off_rd),
      .hist_fix_taken (ftq_rd_taken_rd),
      .hist_fix_branch(hist_fix_branch),
      .hist_rd_hot    (hist_fetch_hot),
      .hist_rd_reach  (hist_fetch_reach),
      .hist_rd_cond   (hist_fetch_cond),
      .hist_rd_taken  (hist_fetch_taken),
      .hist_rd_nb     (hist_fetch_nb),
      .hist_rd_tag    (hist_fetch_tag),
      .hist_rd_path   (hist_fetch_path),
      .hist_rd_lhit   (hist_fetch_lhit),
      .hist_rd_ldir   (hist_fetch_ldir),
      .hist_rd_lid    (hist_fetch_lid)
  );

  // Replay lanes of the next step
  reg [ 7:0] hist_lane_reach_q;
  reg [ 7:0] hist_lane_cond_q;
  reg [ 7:0] hist_lane_taken_q;
  reg [ 7:0] hist_lane_nb_q;
  reg [95:0] hist_lane_tag_q;
  reg [15:0] hist_lane_path_q;
  reg [ 7:0] hist_lane_lhit_q;
  reg [ 7:0] hist_lane_ldir_q;
  reg [47:0] hist_lane_lid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_lane_reach_q <= 8'd0;
      hist_lane_cond_q  <= 8'd0;
      hist_lane_taken_q <= 8'd0;
      hist_lane_nb_q    <= 8'd0;
      hist_lane_tag_q   <= 96'd0;
      hist_lane_path_q  <= 16'd0;
      hist_lane_lhit_q  <= 8'd0;
      hist_lane_ldir_q  <= 8'd0;
      hist_lane_lid_q   <= 48'd0;
    end else begin
      hist_lane_reach_q <= hist_fetch_reach;
      hist_lane_cond_q  <= hist_fetch_cond;
      hist_lane_taken_q <= hist_fetch_taken;
      hist_lane_nb_q    <= hist_fetch_nb;
      hist_lane_tag_q   <= hist_fetch_tag;
      hist_lane_path_q  <= hist_fetch_path;
      hist_lane_lhit_q  <= hist_fetch_lhit;
      hist_lane_ldir_q  <= hist_fetch_ldir;
      hist_lane_lid_q   <= hist_fetch_lid;
    end
  end

  // ==========================================================================
  // Commit bus and snapshots
  // ==========================================================================

  // Lane 0 of a commit comes from P3 or from a park register, and which one
  // is known only late, from the FTQ room and the redirects. Each hart's
  // updates therefore take lane 0 from a source picked by its registered park
  // valid. A full park register holds the only block of its hart in flight,
  // so the hart commits from it while it is full and from P3 otherwise.
  // Lane 1 commits only from P3, and the late lane 1 commit valid picks
  // between the pair's result and lane 0's alone.
  localparam integer LANE1 = AKB_SLOTS;

  reg [AKB_HARTS*AKB_SLOTS-1:0] hist_park_reach_q;
  reg [AKB_HARTS*AKB_SLOTS-1:0] hist_park_cond_q;
  reg [AKB_HARTS*AKB_SLOTS-1:0] hist_park_taken_q;
  reg [AKB_HARTS*AKB_SLOTS-1:0] hist_park_nb_q;
  reg [AKB_HARTS*AKB_SLOTS*TAG_W-1:0] hist_park_tag_q;
  reg [AKB_HARTS*AKB_SLOTS*2-1:0] hist_park_pbits_q;
  reg [AKB_HARTS*AKB_SLOTS-1:0] hist_park_lhit_q;
  reg [AKB_HARTS*AKB_SLOTS-1:0] hist_park_ldir_q;
  reg [AKB_HARTS*AKB_SLOTS*ID_W-1:0] hist_park_lid_q;

  wire [AKB_HARTS*AKB_SLOTS-1:0] hist_own_reach;
  wire [AKB_HARTS*AKB_SLOTS-1:0] hist_own_cond;
  wire [AKB_HARTS*AKB_SLOTS-1:0] hist_own_taken;
  wire [AKB_HARTS*AKB_SLOTS-1:0] hist_own_nb;
  wire [AKB_HARTS*AKB_SLOTS*TAG_W-1:0] hist_own_tag;
  wire [AKB_HARTS*AKB_SLOTS*2-1:0] hist_own_pbits;
  wire [AKB_HARTS*AKB_SLOTS-1:0] hist_own_lhit;
  wire [AKB_HARTS*AKB_SLOTS-1:0] hist_own_ldir;
  wire [AKB_HARTS*AKB_SLOTS*ID_W-1:0] hist_own_lid;

  genvar park;
  generate
    for (park = 0; park < AKB_HARTS; park = park + 1) begin : g_park

      // Park copy of the P3 lane 0 fields
      always @(posedge clk) begin
        if (pipe_park_load[park]) begin
          hist_park_reach_q[park*2+:2]           <= hist_reach_p3[0+:2];
          hist_park_cond_q[park*2+:2]            <= hist_ce_cond[SRC_P3*PAIR_SLOTS+:2];
          hist_park_taken_q[park*2+:2]           <= hist_ce_taken[SRC_P3*PAIR_SLOTS+:2];
          hist_park_nb_q[park*2+:2]              <= hist_ce_nb[SRC_P3*PAIR_SLOTS+:2];
          hist_park_tag_q[park*2*TAG_W+:2*TAG_W] <= hist_ce_tag[SRC_P3*PAIR_SLOTS*TAG_W+:2*TAG_W];
          hist_park_pbits_q[park*4+:4]           <= hist_ce_pbits[SRC_P3*PAIR_SLOTS*2+:4];
          hist_park_lhit_q[park*2+:2]            <= hist_ce_lhit[SRC_P3*PAIR_SLOTS+:2];
          hist_park_ldir_q[park*2+:2]            <= hist_ce_ldir[SRC_P3*PAIR_SLOTS+:2];
          hist_park_lid_q[park*2*ID_W+:2*ID_W]   <= hist_ce_lid[SRC_P3*PAIR_SLOTS*ID_W+:2*ID_W];
        end
      end

      // Lane 0 source of the hart
      wire hist_from_park = pipe_park_valid[park];

      assign hist_own_reach[park*2+:2] = hist_from_park ?
          hist_park_reach_q[park*2+:2] : hist_reach_p3[0+:2];
      assign hist_own_cond[park*2+:2] = hist_from_park ?
          hist_park_cond_q[park*2+:2] : hist_ce_cond[SRC_P3*PAIR_SLOTS+:2];
      assign hist_own_taken[park*2+:2] = hist_from_park ?
          hist_park_taken_q[park*2+:2] : hist_ce_taken[SRC_P3*PAIR_SLOTS+:2];
      assign hist_own_nb[park*2+:2] = hist_from_park ?
          hist_park_nb_q[park*2+:2] : hist_ce_nb[SRC_P3*PAIR_SLOTS+:2];
      assign hist_own_tag[park*2*TAG_W+:2*TAG_W] = hist_from_park ?
          hist_park_tag_q[park*2*TAG_W+:2*TAG_W] : hist_ce_tag[SRC_P3*PAIR_SLOTS*TAG_W+:2*TAG_W];
      assign hist_own_pbits[park*4+:4] = hist_from_park ?
          hist_park_pbits_q[park*4+:4] : hist_ce_pbits[SRC_P3*PAIR_SLOTS*2+:4];
      assign hist_own_lhit[park*2+:2] = hist_from_park ?
          hist_park_lhit_q[park*2+:2] : hist_ce_lhit[SRC_P3*PAIR_SLOTS+:2];
      assign hist_own_ldir[park*2+:2] = hist_from_park ?
          hist_park_ldir_q[park*2+:2] : hist_ce_ldir[SRC_P3*PAIR_SLOTS+:2];
      assign hist_own_lid[park*2*ID_W+:2*ID_W] = hist_from_park ?
          hist_park_lid_q[park*2*ID_W+:2*ID_W] : hist_ce_lid[SRC_P3*PAIR_SLOTS*ID_W+:2*ID_W];
    end
  endgenerate

  wire [HST_W-1:0] hist_final_cmt = pipe_cmt_hart ?
      hist_final_q[HST_W+:HST_W] : hist_final_q[0+:HST_W];
  wire [CNT_ALL-1:0] hist_final_cnt_cmt = pipe_cmt_hart ?
      hist_final_cnt_q[CNT_ALL+:CNT_ALL] : hist_final_cnt_q[0+:CNT_ALL];

  // A snapshot at lane 1 holds H_final after lane 0's block
  wire [AKB_HARTS*HST_W-1:0] hist_final_a_upd;
  wire [AKB_HARTS*CNT_ALL-1:0] hist_final_cnt_a_upd;
  wire [HST_W-1:0] hist_final_a_cmt = pipe_cmt_hart ?
      hist_final_a_upd[HST_W+:HST_W] : hist_final_a_upd[0+:HST_W];
  wire [CNT_ALL-1:0] hist_final_cnt_a_cmt = pipe_cmt_hart ?
      hist_final_cnt_a_upd[CNT_ALL+:CNT_ALL] : hist_final_cnt_a_upd[0+:CNT_ALL];

  wire [2*HST_W-1:0] hist_snap_rd;
  wire [2*CNT_ALL-1:0] hist_snap_cnt_rd;

  akb_hist_snap #(
      .FTQ_DEPTH    (FTQ_DEPTH),
      .RS_DEPTH     (RS_DEPTH),
      .SNAP_INTERVAL(SNAP_INTERVAL)
  ) u_snap (
      .clk          (clk),
      .hist_wr_valid(pipe_cmt_valid),
      .hist_wr_idx  (pipe_cmt_idx),
      .hist_wr_hist ({hist_final_a_cmt, hist_final_cmt}),
      .hist_wr_cnt  ({hist_final_cnt_a_cmt, hist_final_cnt_cmt}),
      .hist_rd_idx  (ftq_rd_idx_rd),
      .hist_rd_hist (hist_snap_rd),
      .hist_rd_cnt  (hist_snap_cnt_rd)
  );

  // ==========================================================================
  // Per-hart state
  // ==========================================================================

  genvar hart;
  generate
    for (hart = 0; hart < AKB_HARTS; hart = hart + 1) begin : g_hart

      wire [HST_W-1:0] hist_spec_cur = hist_spec_q[hart*HST_W+:HST_W];
      wire [HST_W-1:0] hist_final_cur = hist_final_q[hart*HST_W+:HST_W];
      wire [HST_W-1:0] hist_rep_cur = hist_rep_q[hart*HST_W+:HST_W];
      wire [CNT_ALL-1:0] hist_final_cnt_cur = hist_final_cnt_q[hart*CNT_ALL+:CNT_ALL];
      wire [CNT_ALL-1:0] hist_rep_cnt_cur = hist_rep_cnt_q[hart*CNT_ALL+:CNT_ALL];

      wire hist_cmt_own = pipe_cmt_valid[0] & (pipe_cmt_hart == hart);
      wire [1:0] hist_rt_own = ftq_rt_valid & {2{ftq_rt_hart == hart}};

      // Commit and retire updates run on both harts' state, so that the late
      // hart selects of the commit bus and the retire pick a result rather
      // than a history in front of the update.
      wire [HST_W-1:0] hist_final_pair_cmt;
      wire [CNT_ALL-1:0] hist_final_cnt_pair_cmt;
      wire [HST_W-1:0] hist_rep_upd_rt;
      wire [CNT_ALL-1:0] hist_rep_cnt_upd_rt;

      wire [AKB_SLOTS-1:0] hist_a_reach = hist_own_reach[hart*2+:2];
      wire [AKB_SLOTS-1:0] hist_a_cond = hist_own_cond[hart*2+:2];
      wire [AKB_SLOTS-1:0] hist_a_taken = hist_own_taken[hart*2+:2];
      wire [AKB_SLOTS-1:0] hist_a_nb = hist_own_nb[hart*2+:2];
      wire [AKB_SLOTS*TAG_W-1:0] hist_a_tag = hist_own_tag[hart*2*TAG_W+:2*TAG_W];
      wire [AKB_SLOTS*2-1:0] hist_a_pbits = hist_own_pbits[hart*4+:4];
      wire [AKB_SLOTS-1:0] hist_a_lhit = hist_own_lhit[hart*2+:2];
      wire [AKB_SLOTS-1:0] hist_a_ldir = hist_own_ldir[hart*2+:2];
      wire [AKB_SLOTS*ID_W-1:0] hist_a_lid = hist_own_lid[hart*2*ID_W+:2*ID_W];

      wire [AKB_SLOTS-1:0] hist_b_reach = hist_reach_p3[LANE1+:2];
      wire [AKB_SLOTS-1:0] hist_b_taken = hist_ce_taken[SRC_P3*PAIR_SLOTS+LANE1+:2];

      akb_hist_update #(
          .RS_DEPTH(RS_DEPTH),
          .SLOTS   (PAIR_SLOTS)
      ) u_update_cmt (
          .hist_in        (hist_final_cur),
          .hist_slot_reach({hist_b_reach, hist_a_reach}),
          .hist_slot_cond ({hist_ce_cond[SRC_P3*PAIR_SLOTS+LANE1+:2], hist_a_cond}),
          .hist_slot_taken({hist_b_taken, hist_a_taken}),
          .hist_slot_nb   ({hist_ce_nb[SRC_P3*PAIR_SLOTS+LANE1+:2], hist_a_nb}),
          .hist_slot_tag  ({hist_ce_tag[(SRC_P3*PAIR_SLOTS+LANE1)*TAG_W+:2*TAG_W], hist_a_tag}),
          .hist_slot_path ({hist_ce_pbits[(SRC_P3*PAIR_SLOTS+LANE1)*2+:4], hist_a_pbits}),
          .hist_out       (hist_final_pair_cmt)
      );

      // The first-hit filter of a pair lets no two slots of a commit hit one
      // loop entry, which the loop checker asserts (ap_cmt_one_hit_per_entry)
      akb_hist_loop #(
          .SLOTS  (PAIR_SLOTS),
          .ONE_HIT(1)
      ) u_loop_cmt (
          .hist_cnt_in(hist_final_cnt_cur),
          .hist_slot_hit({hist_ce_lhit[SRC_P3*PAIR_SLOTS+LANE1+:2], hist_a_lhit}),
          .hist_slot_reach({hist_b_reach, hist_a_reach}),
          .hist_slot_id({hist_ce_lid[(SRC_P3*PAIR_SLOTS+LANE1)*ID_W+:2*ID_W], hist_a_lid}),
          .hist_slot_cont(~({hist_b_taken, hist_a_taken}
              ^ {hist_ce_ldir[SRC_P3*PAIR_SLOTS+LANE1+:2], hist_a_ldir})),
          .hist_cnt_out(hist_final_cnt_pair_cmt)
      );

      akb_hist_update #(
          .RS_DEPTH(RS_DEPTH),
          .SLOTS   (AKB_SLOTS)
      ) u_update_a_cmt (
          .hist_in        (hist_final_cur),
          .hist_slot_reach(hist_a_reach),
          .hist_slot_cond (hist_a_cond),
          .hist_slot_taken(hist_a_taken),
          .hist_slot_nb   (hist_a_nb),
          .hist_slot_tag  (hist_a_tag),
          .hist_slot_path (hist_a_pbits),
          .hist_out       (hist_final_a_upd[hart*HST_W+:HST_W])
      );

      akb_hist_loop #(
          .SLOTS  (AKB_SLOTS),
          .ONE_HIT(1)
      ) u_loop_a_cmt (
          .hist_cnt_in(hist_final_cnt_cur),
          .hist_slot_hit(hist_a_lhit),
          .hist_slot_reach(hist_a_reach),
          .hist_slot_id(hist_a_lid),
          .hist_slot_cont(~(hist_a_taken ^ hist_a_ldir)),
          .hist_cnt_out(hist_final_cnt_a_upd[hart*CNT_ALL+:CNT_ALL])
      );

      akb_hist_update #(
          .RS_DEPTH(RS_DEPTH),
          .SLOTS   (PAIR_SLOTS)
      ) u_update_rt (
          .hist_in        (hist_rep_cur),
          .hist_slot_reach(hist_reach_rt),
          .hist_slot_cond (hist_ce_cond[SRC_RT*PAIR_SLOTS+:PAIR_SLOTS]),
          .hist_slot_taken(hist_taken_rt),
          .hist_slot_nb   (hist_ce_nb[SRC_RT*PAIR_SLOTS+:PAIR_SLOTS]),
          .hist_slot_tag  (hist_ce_tag[SRC_RT*PAIR_SLOTS*TAG_W+:PAIR_SLOTS*TAG_W]),
          .hist_slot_path (hist_ce_pbits[SRC_RT*PAIR_SLOTS*2+:PAIR_SLOTS*2]),
          .hist_out       (hist_rep_upd_rt)
      );

      akb_hist_loop #(
          .SLOTS(PAIR_SLOTS)
      ) u_loop_rt (
          .hist_cnt_in   (hist_rep_cnt_cur),
          .hist_slot_hit  (hist_ce_lhit[SRC_RT*PAIR_SLOTS+:PAIR_SLOTS]),
          .hist_slot_reach(hist_reach_rt),
          .hist_slot_id  (hist_ce_lid[SRC_RT*PAIR_SLOTS*ID_W+:PAIR_SLOTS*ID_W]),
          .hist_slot_cont(~(hist_taken_rt ^ hist_ce_ldir[SRC_RT*PAIR_SLOTS+:PAIR_SLOTS])),
          .hist_cnt_out  (hist_rep_cnt_upd_rt)
      );

      wire hist_rep_we = hist_rt_own[0];
      wire [HST_W-1:0] hist_rep_next = hist_rep_we ? hist_rep_upd_rt : hist_rep_cur;
      wire [CNT_ALL-1:0] hist_rep_cnt_next = hist_rep_we ? hist_rep_cnt_upd_rt : hist_rep_cnt_cur;

      // Replay engine
      wire hist_flush;
      wire hist_base_we;
      wire [HST_W-1:0] hist_base_out;
      wire [CNT_ALL-1:0] hist_base_cnt_out;
      wire hist_final_we;
      wire [HST_W-1:0] hist_final_out;
      wire [CNT_ALL-1:0] hist_final_cnt_out;
      wire hist_spec_we;
      wire hist_busy;

      akb_hist_replay #(
          .FTQ_DEPTH    (FTQ_DEPTH),
          .RS_DEPTH     (RS_DEPTH),
          .SNAP_INTERVAL(SNAP_INTERVAL)
      ) u_replay (
          .clk               (clk),
          .rst_n             (rst_n),
          .hist_rd_valid     (ftq_rd_valid_rd[hart]),
          .hist_rd_all       (ftq_rd_all_rd[hart]),
          .hist_rd_idx       (ftq_rd_idx_rd[hart*IDX_W+:IDX_W]),
          .hist_head         (ftq_head_idx[hart*IDX_W+:IDX_W]),
          .hist_rt_own       (hist_rt_own),
          .hist_rt_idx1      (ftq_rt_idx[IDX_W+:IDX_W]),
          .hist_snap_in      (hist_snap_rd[hart*HST_W+:HST_W]),
          .hist_snap_cnt_in  (hist_snap_cnt_rd[hart*CNT_ALL+:CNT_ALL]),
          .hist_rep_in       (hist_rep_next),
          .hist_rep_cnt_in   (hist_rep_cnt_next),
          .hist_final_in     (hist_final_cur),
          .hist_final_cnt_in (hist_final_cnt_cur),
          .hist_fetch_hot    (hist_fetch_hot[hart*2*FTQ_DEPTH+:2*FTQ_DEPTH]),
          .hist_lane_reach   (hist_lane_reach_q[hart*4+:4]),
          .hist_lane_cond    (hist_lane_cond_q[hart*4+:4]),
          .hist_lane_taken   (hist_lane_taken_q[hart*4+:4]),
          .hist_lane_nb      (hist_lane_nb_q[hart*4+:4]),
          .hist_lane_tag     (hist_lane_tag_q[hart*48+:48]),
          .hist_lane_path    (hist_lane_path_q[hart*8+:8]),
          .hist_lane_lhit    (hist_lane_lhit_q[hart*4+:4]),
          .hist_lane_ldir    (hist_lane_ldir_q[hart*4+:4]),
          .hist_lane_lid     (hist_lane_lid_q[hart*24+:24]),
          .hist_flush        (hist_flush),
          .hist_base_we      (hist_base_we),
          .hist_base_out     (hist_base_out),
          .hist_base_cnt_out (hist_base_cnt_out),
          .hist_final_we     (hist_final_we),
          .hist_final_out    (hist_final_out),
          .hist_final_cnt_out(hist_final_cnt_out),
          .hist_spec_we      (hist_spec_we),
          .hist_busy         (hist_busy)
      );

      assign hist_repairing[hart] = hist_busy;

      // Sources in priority order. A flush-all loads the replica in the cycle
      // after it is accepted, when the hart holds no entry that could retire.
      wire hist_ovr_own = pipe_p3_override & (pipe_hart_p3 == hart) & ~ftq_rd_valid_rd[hart];
      wire hist_p1_own = pipe_valid_p1[0] & ~pipe_blank_p1 & (pipe_hart_p1 == hart)
          & ~ftq_rd_valid_rd[hart] & ~(pipe_p3_override & (pipe_hart_p3 == hart));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hist_spec_q[hart*HST_W+:HST_W]          <= {HST_W{1'b0}};
          hist_final_q[hart*HST_W+:HST_W]         <= {HST_W{1'b0}};
          hist_rep_q[hart*HST_W+:HST_W]           <= {HST_W{1'b0}};
          hist_final_cnt_q[hart*CNT_ALL+:CNT_ALL] <= {CNT_ALL{1'b0}};
          hist_rep_cnt_q[hart*CNT_ALL+:CNT_ALL]   <= {CNT_ALL{1'b0}};
        end else begin
          hist_rep_q[hart*HST_W+:HST_W]         <= hist_rep_next;
          hist_rep_cnt_q[hart*CNT_ALL+:CNT_ALL] <= hist_rep_cnt_next;

          // A commit of the hart never meets its redirect, flush load or
          // replay, since its blocks are discarded and the first new one
          // commits three cycles after the last step. The commit is tested
          // first because its select and data arrive last.
          if (hist_cmt_own) begin
            hist_final_q[hart*HST_W+:HST_W]         <= pipe_cmt_valid[1] ?
                hist_final_pair_cmt : hist_final_a_upd[hart*HST_W+:HST_W];
            hist_final_cnt_q[hart*CNT_ALL+:CNT_ALL] <= pipe_cmt_valid[1] ?
                hist_final_cnt_pair_cmt : hist_final_cnt_a_upd[hart*CNT_ALL+:CNT_ALL];
          end else if (hist_flush) begin
            hist_final_q[hart*HST_W+:HST_W]         <= hist_rep_cur;
            hist_final_cnt_q[hart*CNT_ALL+:CNT_ALL] <= hist_rep_cnt_cur;
          end else if (hist_base_we) begin
            hist_final_q[hart*HST_W+:HST_W]         <= hist_base_out;
            hist_final_cnt_q[hart*CNT_ALL+:CNT_ALL] <= hist_base_cnt_out;
          end else if (hist_final_we) begin
            hist_final_q[hart*HST_W+:HST_W]         <= hist_final_out;
            hist_final_cnt_q[hart*CNT_ALL+:CNT_ALL] <= hist_final_cnt_out;
          end

          if (hist_flush) begin
            hist_spec_q[hart*HST_W+:HST_W] <= hist_rep_cur;
          end else if (hist_spec_we) begin
            hist_spec_q[hart*HST_W+:HST_W] <= hist_final_out;
          end else if (hist_ovr_own) begin
            hist_spec_q[hart*HST_W+:HST_W] <= hist_spec_ovr_p3;
          end else if (hist_p1_own) begin
            hist_spec_q[hart*HST_W+:HST_W] <= hist_spec_upd_p1;
          end else begin
            hist_spec_q[hart*HST_W+:HST_W] <= hist_spec_cur;
          end
        end
      end

    end
  endgenerate

  // ==========================================================================
  // Events
  // ==========================================================================

  assign hist_events = {
    {(AKB_EV_W - AKB_EV_REPAIR_CYCLE - 1) {1'b0}}, |hist_repairing, {AKB_EV_REPAIR_CYCLE{1'b0}}
  };

endmodule
