// =============================================================================
// akb_loop.v
// Four-way loop predictor with commit-time training
// =============================================================================

module akb_loop (
    input  wire         clk,
    input  wire         clk_tables,
    input  wire         rst_n,
    input  wire [  1:0] ctl_level,
    input  wire [ 31:0] ctl_key0,
    input  wire [ 31:0] ctl_key1,
    input  wire         ctl_sweep,
    input  wire [  1:0] pipe_valid_p1,
    input  wire         pipe_hart_p1,
    input  wire [ 93:0] pipe_pc_p1,
    input  wire         pipe_blank_p1,
    input  wire [  1:0] btb_s0_valid_p1,
    input  wire [  7:0] btb_s0_off_p1,
    input  wire [  5:0] btb_s1_type_p1,
    input  wire [  7:0] btb_s1_off_p1,
    input  wire [ 39:0] hist_loop_cnt_p2,
    input  wire [  1:0] pipe_cmt_valid,
    input  wire         pipe_cmt_hart,
    input  wire [683:0] pipe_cmt_entry,
    input  wire         trn_loop_valid,
    // The training chain reads its own copy of the oldest job, which the
    // bound checker compares with these
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire         trn_loop_hart,
    input  wire [  3:0] trn_loop_slot_valid,
    input  wire [187:0] trn_loop_pc,
    input  wire [  3:0] trn_loop_taken,
    input  wire [  3:0] trn_loop_hit,
    input  wire [ 23:0] trn_loop_id,
    input  wire [255:0] trn_loop_hot,
    input  wire [ 39:0] trn_loop_cnt,
    input  wire [  3:0] trn_loop_alloc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [182:0] trn_loop_next,
    output wire [ 23:0] loop_id_p2,
    output wire [  3:0] loop_hit_p3,
    output wire [ 23:0] loop_id_p3,
    output wire [  3:0] loop_dir_p3,
    output wire [  3:0] loop_use_p3,
    output wire [  3:0] loop_pred_p3
);

  // Shared definitions, not all of which are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "akb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOTS = AKB_LANES * AKB_SLOTS;
  localparam integer ENTRIES = AKB_LOOP_ENTRIES;
  localparam integer ID_W = AKB_LOOP_ID_W;
  localparam integer SET_W = AKB_LOOP_SET_W;
  localparam integer WAYS = AKB_LOOP_WAYS;
  localparam integer WAY_W = ID_W - SET_W;
  localparam integer TAG_W = AKB_LOOP_TAG_W;
  localparam integer CNT_W = AKB_LOOP_CNT_W;
  localparam integer CONF_W = AKB_LOOP_CONF_W;
  localparam integer SRC_W = SLOTS + 2;

  // ===========================================================================
  // Table and pending write
  // ===========================================================================

  wire [         ENTRIES-1:0] loop_valid;
  wire [   ENTRIES*TAG_W-1:0] loop_tag;
  wire [         ENTRIES-1:0] loop_dir;
  wire [   ENTRIES*CNT_W-1:0] loop_trip;
  wire [  ENTRIES*CONF_W-1:0] loop_conf;

  wire [     SLOTS*TAG_W-1:0] loop_pend_tag_tr;
  wire [           SLOTS-1:0] loop_pend_dir_tr;
  wire [     SLOTS*SRC_W-1:0] loop_pend_src_tr;
  wire [    SLOTS*CONF_W-1:0] loop_pend_conf_tr;
  wire [     SLOTS*SLOTS-1:0] loop_pend_base_eq_tr;
  wire [     SLOTS*SLOTS-1:0] loop_pend_base_ge_tr;
  wire [     SLOTS*SLOTS-1:0] loop_pend_cnt_eq_tr;
  wire [     SLOTS*SLOTS-1:0] loop_pend_cnt_ge_tr;
  wire [     SLOTS*CNT_W-1:0] loop_pend_trip_tr;
  wire [           SLOTS-1:0] loop_pend_sure_tr;
  wire [           SLOTS-1:0] loop_pend_weak_tr;
  wire [     SLOTS*SLOTS-1:0] loop_pend_at_tr;
  wire [     SLOTS*SLOTS-1:0] loop_pend_at_new_tr;
  wire [SLOTS*WAYS*SLOTS-1:0] loop_pend_way_tr;
  wire [SLOTS*WAYS*SLOTS-1:0] loop_pend_look_p2;
  wire [SLOTS*WAYS*SLOTS-1:0] loop_pend_look_new_p2;

  // Training job and its slot outcomes
  wire [      SLOTS*ID_W-1:0] loop_id_nx;
  wire [     SLOTS*SET_W-1:0] loop_pset_nx;
  wire [     SLOTS*CNT_W-1:0] loop_cnt_nx;
  wire [      SLOTS*ID_W-1:0] loop_id_tr;
  wire [     SLOTS*SET_W-1:0] loop_pset_tr;
  wire [     SLOTS*TAG_W-1:0] loop_ptag_tr;
  wire [     SLOTS*CNT_W-1:0] loop_cnt_tr;
  wire [           SLOTS-1:0] loop_we_tr;
  wire [           SLOTS-1:0] loop_new_tr;
  wire [     SLOTS*WAY_W-1:0] loop_wway_tr;
  wire [      SLOTS*WAYS-1:0] loop_alloc_way_tr;
  wire [           SLOTS-1:0] loop_wdir_tr;
  wire [     SLOTS*SRC_W-1:0] loop_wsrc_tr;
  wire [    SLOTS*CONF_W-1:0] loop_wconf_tr;
  wire [     SLOTS*CNT_W-1:0] loop_base_trip_nx;

  // Sets of the next P2 cycle
  wire [     SLOTS*SET_W-1:0] loop_set_next_p1;

  akb_loop_table u_table (
      .clk_tables           (clk_tables),
      .rst_n                (rst_n),
      .ctl_sweep            (ctl_sweep),
      .trn_loop_valid       (trn_loop_valid),
      .loop_we_tr           (loop_we_tr),
      .loop_new_tr          (loop_new_tr),
      .loop_id_tr           (loop_id_tr),
      .loop_pset_tr         (loop_pset_tr),
      .loop_wway_tr         (loop_wway_tr),
      .loop_alloc_way_tr    (loop_alloc_way_tr),
      .loop_ptag_tr         (loop_ptag_tr),
      .loop_wdir_tr         (loop_wdir_tr),
      .loop_wsrc_tr         (loop_wsrc_tr),
      .loop_base_trip_nx    (loop_base_trip_nx),
      .loop_cnt_tr          (loop_cnt_tr),
      .loop_wconf_tr        (loop_wconf_tr),
      .loop_id_nx           (loop_id_nx),
      .loop_pset_nx         (loop_pset_nx),
      .loop_cnt_nx          (loop_cnt_nx),
      .loop_set_next_p1     (loop_set_next_p1),
      .loop_valid           (loop_valid),
      .loop_tag             (loop_tag),
      .loop_dir             (loop_dir),
      .loop_trip            (loop_trip),
      .loop_conf            (loop_conf),
      .loop_pend_tag_tr     (loop_pend_tag_tr),
      .loop_pend_dir_tr     (loop_pend_dir_tr),
      .loop_pend_src_tr     (loop_pend_src_tr),
      .loop_pend_conf_tr    (loop_pend_conf_tr),
      .loop_pend_base_eq_tr (loop_pend_base_eq_tr),
      .loop_pend_base_ge_tr (loop_pend_base_ge_tr),
      .loop_pend_cnt_eq_tr  (loop_pend_cnt_eq_tr),
      .loop_pend_cnt_ge_tr  (loop_pend_cnt_ge_tr),
      .loop_pend_trip_tr    (loop_pend_trip_tr),
      .loop_pend_sure_tr    (loop_pend_sure_tr),
      .loop_pend_weak_tr    (loop_pend_weak_tr),
      .loop_pend_at_tr      (loop_pend_at_tr),
      .loop_pend_at_new_tr  (loop_pend_at_new_tr),
      .loop_pend_way_tr     (loop_pend_way_tr),
      .loop_pend_look_p2    (loop_pend_look_p2),
      .loop_pend_look_new_p2(loop_pend_look_new_p2)
  );

  // ===========================================================================
  // P1 to P3 lookup
  // ===========================================================================

  akb_loop_look u_look (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_level            (ctl_level),
      .ctl_key0             (ctl_key0),
      .ctl_key1             (ctl_key1),
      .pipe_valid_p1        (pipe_valid_p1),
      .pipe_hart_p1         (pipe_hart_p1),
      .pipe_pc_p1           (pipe_pc_p1),
      .pipe_blank_p1        (pipe_blank_p1),
      .btb_s0_valid_p1      (btb_s0_valid_p1),
      .btb_s0_off_p1        (btb_s0_off_p1),
      .btb_s1_type_p1       (btb_s1_type_p1),
      .btb_s1_off_p1        (btb_s1_off_p1),
      .hist_loop_cnt_p2     (hist_loop_cnt_p2),
      .pipe_cmt_valid       (pipe_cmt_valid),
      .pipe_cmt_hart        (pipe_cmt_hart),
      .pipe_cmt_entry       (pipe_cmt_entry),
      .loop_valid           (loop_valid),
      .loop_tag             (loop_tag),
      .loop_dir             (loop_dir),
      .loop_trip            (loop_trip),
      .loop_conf            (loop_conf),
      .loop_pend_tag_tr     (loop_pend_tag_tr),
      .loop_pend_dir_tr     (loop_pend_dir_tr),
      .loop_pend_trip_tr    (loop_pend_trip_tr),
      .loop_pend_sure_tr    (loop_pend_sure_tr),
      .loop_pend_look_p2    (loop_pend_look_p2),
      .loop_pend_look_new_p2(loop_pend_look_new_p2),
      .loop_set_next_p1     (loop_set_next_p1),
      .loop_id_p2           (loop_id_p2),
      .loop_hit_p3          (loop_hit_p3),
      .loop_id_p3           (loop_id_p3),
      .loop_dir_p3          (loop_dir_p3),
      .loop_use_p3          (loop_use_p3),
      .loop_pred_p3         (loop_pred_p3)
  );

  // ===========================================================================
  // Training chain
  // ===========================================================================

  akb_loop_train u_train (
      .clk                 (clk),
      .ctl_key0            (ctl_key0),
      .ctl_key1            (ctl_key1),
      .trn_loop_valid      (trn_loop_valid),
      .trn_loop_next       (trn_loop_next),
      .loop_valid          (loop_valid),
      .loop_tag            (loop_tag),
      .loop_dir            (loop_dir),
      .loop_trip           (loop_trip),
      .loop_conf           (loop_conf),
      .loop_pend_tag_tr    (loop_pend_tag_tr),
      .loop_pend_dir_tr    (loop_pend_dir_tr),
      .loop_pend_src_tr    (loop_pend_src_tr),
      .loop_pend_trip_tr   (loop_pend_trip_tr),
      .loop_pend_conf_tr   (loop_pend_conf_tr),
      .loop_pend_weak_tr   (loop_pend_weak_tr),
      .loop_pend_base_eq_tr(loop_pend_base_eq_tr),
      .loop_pend_base_ge_tr(loop_pend_base_ge_tr),
      .loop_pend_cnt_eq_tr (loop_pend_cnt_eq_tr),
      .loop_pend_cnt_ge_tr (loop_pend_cnt_ge_tr),
      .loop_pend_at_tr     (loop_pend_at_tr),
      .loop_pend_at_new_tr (loop_pend_at_new_tr),
      .loop_pend_way_tr    (loop_pend_way_tr),
      .loop_id_nx          (loop_id_nx),
      .loop_pset_nx        (loop_pset_nx),
      .loop_cnt_nx         (loop_cnt_nx),
      .loop_id_tr          (loop_id_tr),
      .loop_pset_tr        (loop_pset_tr),
      .loop_ptag_tr        (loop_ptag_tr),
      .loop_cnt_tr         (loop_cnt_tr),
      .loop_we_tr          (loop_we_tr),
      .loop_new_tr         (loop_new_tr),
      .loop_wway_tr        (loop_wway_tr),
      .loop_alloc_way_tr   (loop_alloc_way_tr),
      .loop_wdir_tr        (loop_wdir_tr),
      .loop_wsrc_tr        (loop_wsrc_tr),
      .loop_wconf_tr       (loop_wconf_tr),
      .loop_base_trip_nx   (loop_base_trip_nx)
  );

endmodule
