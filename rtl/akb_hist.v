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
    // Hart halves are already in the FTQ indices
    /* verilator lint_off UNUSEDSIGNAL */
    input wire        ctl_two_hart,
    /* verilator lint_on UNUSEDSIGNAL */

    // P1 block
    input wire        pipe_valid_p1,
    input wire        pipe_hart_p1,
    input wire [46:0] pipe_pc_p1,
    input wire        pipe_blank_p1,
    input wire [ 1:0] pipe_slot_valid_p1,
    input wire [ 7:0] pipe_slot_off_p1,
    input wire [ 5:0] pipe_slot_type_p1,
    input wire [ 1:0] pipe_reach_p1,
    input wire [ 1:0] pipe_taken_p1,
    input wire [ 3:0] bfn_status_p1,

    // P3 block and commit bus, of which only the history fields are read
    input wire         pipe_hart_p3,
    input wire [ 11:0] loop_id_p3,
    input wire         pipe_p3_override,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [335:0] pipe_blk_p3,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire         pipe_cmt_valid,
    input wire         pipe_cmt_hart,
    input wire [  5:0] pipe_cmt_idx,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [335:0] pipe_cmt_entry,
    /* verilator lint_on UNUSEDSIGNAL */

    // FTQ head and redirect
    input wire [11:0] ftq_head_idx,
    input wire [ 1:0] ftq_rd_valid_rd,
    input wire [ 1:0] ftq_rd_all_rd,
    input wire [11:0] ftq_rd_idx_rd,
    input wire [ 7:0] ftq_rd_off_rd,
    input wire [ 1:0] ftq_rd_taken_rd,
    input wire [ 5:0] ftq_rd_type_rd,

    // Retire
    input wire         ftq_rt_valid,
    input wire         ftq_rt_hart,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [  5:0] ftq_rt_idx,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [  3:0] ftq_rt_outcome,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [335:0] ftq_rt_entry,
    /* verilator lint_on UNUSEDSIGNAL */

    // P1 outputs
    output wire [RS_DEPTH*8-1:0] hist_w1d_row_p1,
    output wire [  RS_DEPTH-1:0] hist_rs_valid_p1,
    output wire [  RS_DEPTH-1:0] hist_rs_out_p1,
    output wire [          10:0] hist_ghist_p1,
    output wire [          31:0] hist_path_p1,

    // P3 and repair outputs
    output wire [19:0] hist_loop_cnt_p3,
    output wire [ 1:0] hist_repairing,

    // Retire outputs
    output wire [RS_DEPTH*8-1:0] hist_w1d_row_rt,
    output wire [  RS_DEPTH-1:0] hist_rs_valid_rt,
    output wire [  RS_DEPTH-1:0] hist_rs_out_rt,
    output wire [          10:0] hist_ghist_rt,
    output wire [          31:0] hist_path_rt,
    output wire [          19:0] hist_loop_cnt_rt,

    output wire [15:0] hist_events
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
  localparam integer NSNAP = FTQ_DEPTH / SNAP_INTERVAL;
  localparam integer SNAP_SHIFT = $clog2(SNAP_INTERVAL);
  localparam integer SNAP_SEL_W = IDX_W - SNAP_SHIFT;
  localparam [IDX_W-1:0] SNAP_LOW = SNAP_INTERVAL[IDX_W-1:0] - 1'b1;

  // Commit entry sources decoded below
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

  reg [NSNAP*HST_W-1:0] hist_snap_q;
  reg [NSNAP*CNT_ALL-1:0] hist_snap_cnt_q;

  // ==========================================================================
  // P1 update and hashes
  // ==========================================================================

  wire [HST_W-1:0] hist_spec_p1 = pipe_hart_p1 ? hist_spec_q[HST_W+:HST_W] : hist_spec_q[0+:HST_W];
  wire [31:0] hist_key_p1 = pipe_hart_p1 ? ctl_key1 : ctl_key0;

  wire [1:0] hist_reach_p1 = pipe_slot_valid_p1 & pipe_reach_p1;
  wire [1:0] hist_cond_p1;
  wire [1:0] hist_nb_p1;
  wire [2*TAG_W-1:0] hist_tag_p1;
  wire [3:0] hist_pbits_p1;
  wire [HST_W-1:0] hist_spec_upd_p1;

  genvar slot;
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_slot_p1
      wire [PC_W-1:0] hist_slot_pc = {pipe_pc_p1[PC_W-1:AKB_OFF_W], pipe_slot_off_p1[slot*4+:4]};
      assign hist_cond_p1[slot] = (pipe_slot_type_p1[slot*3+:3] == AKB_BR_COND);
      assign hist_nb_p1[slot] = (bfn_status_p1[slot*2+:2] == AKB_ST_NON_BIASED);
      assign hist_tag_p1[slot*TAG_W+:TAG_W] = akb_rs_tag(hist_slot_pc);
      assign hist_pbits_p1[slot*2+:2] = akb_path_bits(hist_slot_pc);
    end
  endgenerate

  akb_hist_update #(
      .RS_DEPTH(RS_DEPTH),
      .SLOTS   (2)
  ) u_update_p1 (
      .hist_in        (hist_spec_p1),
      .hist_slot_reach(hist_reach_p1),
      .hist_slot_cond (hist_cond_p1),
      .hist_slot_taken(pipe_taken_p1),
      .hist_slot_nb   (hist_nb_p1),
      .hist_slot_tag  (hist_tag_p1),
      .hist_slot_path (hist_pbits_p1),
      .hist_out       (hist_spec_upd_p1)
  );

  akb_hist_hash #(
      .RS_DEPTH(RS_DEPTH)
  ) u_hash_p1 (
      .hist_in      (hist_spec_p1),
      .hist_pc      (pipe_pc_p1),
      .hist_key     (hist_key_p1),
      .hist_hart    (pipe_hart_p1),
      .hist_w1d_row (hist_w1d_row_p1),
      .hist_rs_valid(hist_rs_valid_p1),
      .hist_rs_out  (hist_rs_out_p1),
      .hist_ghist   (hist_ghist_p1),
      .hist_path    (hist_path_p1)
  );

  // ==========================================================================
  // Commit entry decode
  // ==========================================================================

  // Each source reads its own subset of the fields
  /* verilator lint_off UNUSEDSIGNAL */
  wire [5:0] hist_ce_valid;
  wire [5:0] hist_ce_reach;
  wire [5:0] hist_ce_taken;
  wire [5:0] hist_ce_cond;
  wire [11:0] hist_ce_stat;
  wire [5:0] hist_ce_nb;
  wire [23:0] hist_ce_off;
  wire [6*TAG_W-1:0] hist_ce_tag;
  wire [11:0] hist_ce_pbits;
  wire [5:0] hist_ce_lhit;
  wire [5:0] hist_ce_ldir;
  wire [6*ID_W-1:0] hist_ce_lid;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar src;
  generate
    for (src = 0; src < 3; src = src + 1) begin : g_ce
      wire [AKB_CE_W-1:0] hist_entry = (src == SRC_P3) ? pipe_blk_p3 :
          ((src == SRC_CMT) ? pipe_cmt_entry : ftq_rt_entry);
      wire [PC_W-1:AKB_OFF_W] hist_region = hist_entry[AKB_CE_PC_LSB+AKB_OFF_W+:PC_W-AKB_OFF_W];

      for (slot = 0; slot < 2; slot = slot + 1) begin : g_slot
        localparam integer OUT = src * 2 + slot;
        wire [AKB_CS_W-1:0] hist_cs = hist_entry[AKB_CE_SLOT_LSB+slot*AKB_CS_W+:AKB_CS_W];
        wire [AKB_OFF_W-1:0] hist_off = hist_cs[AKB_CS_OFF_LSB+:AKB_OFF_W];
        wire [PC_W-1:0] hist_slot_pc = {hist_region, hist_off};
        wire [1:0] hist_stat = hist_cs[AKB_CS_STAT_LSB+:2];

        assign hist_ce_valid[OUT] = hist_cs[AKB_CS_VALID_BIT] & ~hist_entry[AKB_CE_BLANK_BIT];
        assign hist_ce_reach[OUT] = hist_cs[AKB_CS_REACH_BIT];
        assign hist_ce_taken[OUT] = hist_cs[AKB_CS_TAKEN_BIT];
        assign hist_ce_cond[OUT] = (hist_cs[AKB_CS_TYPE_LSB+:3] == AKB_BR_COND);
        assign hist_ce_stat[OUT*2+:2] = hist_stat;
        assign hist_ce_nb[OUT] = (hist_stat == AKB_ST_NON_BIASED);
        assign hist_ce_off[OUT*4+:4] = hist_off;
        assign hist_ce_tag[OUT*TAG_W+:TAG_W] = akb_rs_tag(hist_slot_pc);
        assign hist_ce_pbits[OUT*2+:2] = akb_path_bits(hist_slot_pc);
        assign hist_ce_lhit[OUT] = hist_cs[AKB_CS_LHIT_BIT];
        assign hist_ce_ldir[OUT] = hist_cs[AKB_CS_LDIR_BIT];
        assign hist_ce_lid[OUT*ID_W+:ID_W] = hist_cs[AKB_CS_LID_LSB+:ID_W];
      end
    end
  endgenerate

  // ==========================================================================
  // P3 override
  // ==========================================================================

  wire [HST_W-1:0] hist_final_p3 = pipe_hart_p3 ? hist_final_q[HST_W+:HST_W] : hist_final_q[0+:HST_W];
  wire [HST_W-1:0] hist_spec_ovr_p3;

  akb_hist_update #(
      .RS_DEPTH(RS_DEPTH),
      .SLOTS   (2)
  ) u_update_p3 (
      .hist_in        (hist_final_p3),
      .hist_slot_reach(hist_ce_valid[SRC_P3*2+:2] & hist_ce_reach[SRC_P3*2+:2]),
      .hist_slot_cond (hist_ce_cond[SRC_P3*2+:2]),
      .hist_slot_taken(hist_ce_taken[SRC_P3*2+:2]),
      .hist_slot_nb   (hist_ce_nb[SRC_P3*2+:2]),
      .hist_slot_tag  (hist_ce_tag[SRC_P3*2*TAG_W+:2*TAG_W]),
      .hist_slot_path (hist_ce_pbits[SRC_P3*4+:4]),
      .hist_out       (hist_spec_ovr_p3)
  );

  // Loop counts read in P3
  wire [CNT_ALL-1:0] hist_final_cnt_p3 = pipe_hart_p3 ?
      hist_final_cnt_q[CNT_ALL+:CNT_ALL] : hist_final_cnt_q[0+:CNT_ALL];

  assign hist_loop_cnt_p3 = {
    hist_final_cnt_p3[loop_id_p3[ID_W+:ID_W]*CNT_W+:CNT_W],
    hist_final_cnt_p3[loop_id_p3[0+:ID_W]*CNT_W+:CNT_W]
  };

  // ==========================================================================
  // Retire update of the replica
  // ==========================================================================

  wire [HST_W-1:0] hist_rep_rt = ftq_rt_hart ? hist_rep_q[HST_W+:HST_W] : hist_rep_q[0+:HST_W];
  wire [CNT_ALL-1:0] hist_rep_cnt_rt = ftq_rt_hart ?
      hist_rep_cnt_q[CNT_ALL+:CNT_ALL] : hist_rep_cnt_q[0+:CNT_ALL];
  wire [31:0] hist_key_rt = ftq_rt_hart ? ctl_key1 : ctl_key0;
  wire hist_live_rt = ftq_rt_valid & ~ftq_rt_entry[AKB_CE_BLANK_BIT];

  // Retire outcomes are the directions, and only resolved branches take part
  wire [1:0] hist_reach_rt;
  wire [1:0] hist_taken_rt;
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_slot_rt
      wire [1:0] hist_outcome = ftq_rt_outcome[slot*2+:2];
      assign hist_reach_rt[slot] = hist_ce_valid[SRC_RT*2+slot]
          & ((hist_outcome == AKB_OUT_NOT_TAKEN) | (hist_outcome == AKB_OUT_TAKEN));
      assign hist_taken_rt[slot] = (hist_outcome == AKB_OUT_TAKEN);
    end
  endgenerate

  // Retire-side outputs come from the replica before this retire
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

  assign hist_loop_cnt_rt = {
    hist_rep_cnt_rt[hist_ce_lid[(SRC_RT*2+1)*ID_W+:ID_W]*CNT_W+:CNT_W],
    hist_rep_cnt_rt[hist_ce_lid[SRC_RT*2*ID_W+:ID_W]*CNT_W+:CNT_W]
  };

  // ==========================================================================
  // Replay records
  // ==========================================================================

  wire [1:0] hist_fix_en = ftq_rd_valid_rd & ~ftq_rd_all_rd;
  wire [1:0] hist_fix_branch = {
    ftq_rd_type_rd[5:3] != AKB_RD_FLUSH, ftq_rd_type_rd[2:0] != AKB_RD_FLUSH
  };

  wire [23:0] hist_fetch_idx;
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
      .hist_wr_valid  (hist_ce_valid[SRC_CMT*2+:2]),
      .hist_wr_reach  (hist_ce_reach[SRC_CMT*2+:2]),
      .hist_wr_cond   (hist_ce_cond[SRC_CMT*2+:2]),
      .hist_wr_taken  (hist_ce_taken[SRC_CMT*2+:2]),
      .hist_wr_stat   (hist_ce_stat[SRC_CMT*4+:4]),
      .hist_wr_off    (hist_ce_off[SRC_CMT*8+:8]),
      .hist_wr_tag    (hist_ce_tag[SRC_CMT*2*TAG_W+:2*TAG_W]),
      .hist_wr_lhit   (hist_ce_lhit[SRC_CMT*2+:2]),
      .hist_wr_ldir   (hist_ce_ldir[SRC_CMT*2+:2]),
      .hist_wr_lid    (hist_ce_lid[SRC_CMT*2*ID_W+:2*ID_W]),
      .hist_fix_en    (hist_fix_en),
      .hist_fix_idx   (ftq_rd_idx_rd),
      .hist_fix_off   (ftq_rd_off_rd),
      .hist_fix_taken (ftq_rd_taken_rd),
      .hist_fix_branch(hist_fix_branch),
      .hist_rd_idx    (hist_fetch_idx),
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
  // Commit bus
  // ==========================================================================

  wire [HST_W-1:0] hist_final_cmt = pipe_cmt_hart ?
      hist_final_q[HST_W+:HST_W] : hist_final_q[0+:HST_W];
  wire [CNT_ALL-1:0] hist_final_cnt_cmt = pipe_cmt_hart ?
      hist_final_cnt_q[CNT_ALL+:CNT_ALL] : hist_final_cnt_q[0+:CNT_ALL];

  wire [1:0] hist_reach_cmt = hist_ce_valid[SRC_CMT*2+:2] & hist_ce_reach[SRC_CMT*2+:2];

  // Snapshot of H_final before the block
  wire hist_snap_we = pipe_cmt_valid & ((pipe_cmt_idx & SNAP_LOW) == {IDX_W{1'b0}});
  wire [SNAP_SEL_W-1:0] hist_snap_wsel = pipe_cmt_idx[IDX_W-1:SNAP_SHIFT];

  genvar snap;
  generate
    for (snap = 0; snap < NSNAP; snap = snap + 1) begin : g_snap
      // Snapshots are storage and are not reset
      always @(posedge clk) begin
        if (hist_snap_we && (hist_snap_wsel == snap)) begin
          hist_snap_q[snap*HST_W+:HST_W]         <= hist_final_cmt;
          hist_snap_cnt_q[snap*CNT_ALL+:CNT_ALL] <= hist_final_cnt_cmt;
        end
      end
    end
  endgenerate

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

      // Replay engine
      wire [SNAP_SEL_W-1:0] hist_snap_sel = ftq_rd_idx_rd[hart*IDX_W+SNAP_SHIFT+:SNAP_SEL_W];
      wire hist_flush;
      wire hist_base_we;
      wire [HST_W-1:0] hist_base_out;
      wire [CNT_ALL-1:0] hist_base_cnt_out;
      wire hist_final_we;
      wire [HST_W-1:0] hist_final_out;
      wire [CNT_ALL-1:0] hist_final_cnt_out;
      wire hist_spec_we;
      wire hist_busy;
      wire hist_cmt_own = pipe_cmt_valid & (pipe_cmt_hart == hart);

      // Commit and retire updates run on both harts' state, so that the late
      // hart selects of the commit bus and the retire pick a result rather
      // than a history in front of the update.
      wire [HST_W-1:0] hist_final_upd_cmt;
      wire [CNT_ALL-1:0] hist_final_cnt_upd_cmt;
      wire [HST_W-1:0] hist_rep_upd_rt;
      wire [CNT_ALL-1:0] hist_rep_cnt_upd_rt;

      akb_hist_update #(
          .RS_DEPTH(RS_DEPTH),
          .SLOTS   (2)
      ) u_update_cmt (
          .hist_in        (hist_final_cur),
          .hist_slot_reach(hist_reach_cmt),
          .hist_slot_cond (hist_ce_cond[SRC_CMT*2+:2]),
          .hist_slot_taken(hist_ce_taken[SRC_CMT*2+:2]),
          .hist_slot_nb   (hist_ce_nb[SRC_CMT*2+:2]),
          .hist_slot_tag  (hist_ce_tag[SRC_CMT*2*TAG_W+:2*TAG_W]),
          .hist_slot_path (hist_ce_pbits[SRC_CMT*4+:4]),
          .hist_out       (hist_final_upd_cmt)
      );

      akb_hist_loop #(
          .SLOTS(2)
      ) u_loop_cmt (
          .hist_cnt_in   (hist_final_cnt_cur),
          .hist_slot_hit (hist_reach_cmt & hist_ce_lhit[SRC_CMT*2+:2]),
          .hist_slot_id  (hist_ce_lid[SRC_CMT*2*ID_W+:2*ID_W]),
          .hist_slot_cont(~(hist_ce_taken[SRC_CMT*2+:2] ^ hist_ce_ldir[SRC_CMT*2+:2])),
          .hist_cnt_out  (hist_final_cnt_upd_cmt)
      );

      akb_hist_update #(
          .RS_DEPTH(RS_DEPTH),
          .SLOTS   (2)
      ) u_update_rt (
          .hist_in        (hist_rep_cur),
          .hist_slot_reach(hist_reach_rt),
          .hist_slot_cond (hist_ce_cond[SRC_RT*2+:2]),
          .hist_slot_taken(hist_taken_rt),
          .hist_slot_nb   (hist_ce_nb[SRC_RT*2+:2]),
          .hist_slot_tag  (hist_ce_tag[SRC_RT*2*TAG_W+:2*TAG_W]),
          .hist_slot_path (hist_ce_pbits[SRC_RT*4+:4]),
          .hist_out       (hist_rep_upd_rt)
      );

      akb_hist_loop #(
          .SLOTS(2)
      ) u_loop_rt (
          .hist_cnt_in   (hist_rep_cnt_cur),
          .hist_slot_hit (hist_reach_rt & hist_ce_lhit[SRC_RT*2+:2]),
          .hist_slot_id  (hist_ce_lid[SRC_RT*2*ID_W+:2*ID_W]),
          .hist_slot_cont(~(hist_taken_rt ^ hist_ce_ldir[SRC_RT*2+:2])),
          .hist_cnt_out  (hist_rep_cnt_upd_rt)
      );

      wire hist_rep_we = hist_live_rt & (ftq_rt_hart == hart);
      wire [HST_W-1:0] hist_rep_next = hist_rep_we ? hist_rep_upd_rt : hist_rep_cur;
      wire [CNT_ALL-1:0] hist_rep_cnt_next = hist_rep_we ? hist_rep_cnt_upd_rt : hist_rep_cnt_cur;

      // Snapshot read as an AND-OR mux, zero for an index past the last one
      reg [HST_W-1:0] hist_snap_rd;
      reg [CNT_ALL-1:0] hist_snap_cnt_rd;
      integer snap_idx;
      always @(*) begin
        hist_snap_rd     = {HST_W{1'b0}};
        hist_snap_cnt_rd = {CNT_ALL{1'b0}};
        for (snap_idx = 0; snap_idx < NSNAP; snap_idx = snap_idx + 1) begin
          if ({{(32 - SNAP_SEL_W) {1'b0}}, hist_snap_sel} == snap_idx) begin
            hist_snap_rd     = hist_snap_rd | hist_snap_q[snap_idx*HST_W+:HST_W];
            hist_snap_cnt_rd = hist_snap_cnt_rd | hist_snap_cnt_q[snap_idx*CNT_ALL+:CNT_ALL];
          end
        end
      end

      akb_hist_replay #(
          .RS_DEPTH     (RS_DEPTH),
          .SNAP_INTERVAL(SNAP_INTERVAL)
      ) u_replay (
          .clk               (clk),
          .rst_n             (rst_n),
          .hist_rd_valid     (ftq_rd_valid_rd[hart]),
          .hist_rd_all       (ftq_rd_all_rd[hart]),
          .hist_rd_idx       (ftq_rd_idx_rd[hart*IDX_W+:IDX_W]),
          .hist_head_idx     (ftq_head_idx[hart*IDX_W+:IDX_W]),
          .hist_rt_own       (ftq_rt_valid & (ftq_rt_hart == hart)),
          .hist_snap_in      (hist_snap_rd),
          .hist_snap_cnt_in  (hist_snap_cnt_rd),
          .hist_rep_in       (hist_rep_next),
          .hist_rep_cnt_in   (hist_rep_cnt_next),
          .hist_final_in     (hist_final_cur),
          .hist_final_cnt_in (hist_final_cnt_cur),
          .hist_fetch_idx    (hist_fetch_idx[hart*12+:12]),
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
      wire hist_p1_own = pipe_valid_p1 & ~pipe_blank_p1 & (pipe_hart_p1 == hart)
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
            hist_final_q[hart*HST_W+:HST_W]         <= hist_final_upd_cmt;
            hist_final_cnt_q[hart*CNT_ALL+:CNT_ALL] <= hist_final_cnt_upd_cmt;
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
