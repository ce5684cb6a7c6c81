// =============================================================================
// akb_loop_train.v
// Loop training chain of the oldest job
// =============================================================================

module akb_loop_train (
    input  wire         clk,
    input  wire [ 31:0] ctl_key0,
    input  wire [ 31:0] ctl_key1,
    input  wire         trn_loop_valid,
    input  wire [182:0] trn_loop_next,
    // Table flops and the pending write over them
    input  wire [ 63:0] loop_valid,
    input  wire [639:0] loop_tag,
    input  wire [ 63:0] loop_dir,
    input  wire [639:0] loop_trip,
    input  wire [127:0] loop_conf,
    input  wire [ 39:0] loop_pend_tag_tr,
    input  wire [  3:0] loop_pend_dir_tr,
    input  wire [ 23:0] loop_pend_src_tr,
    input  wire [ 39:0] loop_pend_trip_tr,
    input  wire [  7:0] loop_pend_conf_tr,
    input  wire [  3:0] loop_pend_weak_tr,
    input  wire [ 15:0] loop_pend_base_eq_tr,
    input  wire [ 15:0] loop_pend_base_ge_tr,
    input  wire [ 15:0] loop_pend_cnt_eq_tr,
    input  wire [ 15:0] loop_pend_cnt_ge_tr,
    input  wire [ 15:0] loop_pend_at_tr,
    input  wire [ 15:0] loop_pend_at_new_tr,
    input  wire [ 63:0] loop_pend_way_tr,
    // Job fields of the next cycle
    output wire [ 23:0] loop_id_nx,
    output wire [ 15:0] loop_pset_nx,
    output wire [ 39:0] loop_cnt_nx,
    // Job registers
    output reg  [ 23:0] loop_id_tr,
    output reg  [ 15:0] loop_pset_tr,
    output reg  [ 39:0] loop_ptag_tr,
    output reg  [ 39:0] loop_cnt_tr,
    // Slot outcomes at the commit
    output wire [  3:0] loop_we_tr,
    output wire [  3:0] loop_new_tr,
    output wire [  7:0] loop_wway_tr,
    output wire [ 15:0] loop_alloc_way_tr,
    output wire [  3:0] loop_wdir_tr,
    output wire [ 23:0] loop_wsrc_tr,
    output wire [  7:0] loop_wconf_tr,
    output wire [ 39:0] loop_base_trip_nx
);

  // Shared definitions, not all of which are used here
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "akb_defs.vh"
  `include "akb_hash.vh"
  `include "akb_loop_last.vh"
  /* verilator lint_on UNUSEDSIGNAL */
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
  localparam integer PC_W = AKB_PC_W;

  // Trip sources of a training view, one-hot
  localparam integer SRC_W = SLOTS + 2;
  localparam integer SRC_BASE = 0;
  localparam integer SRC_ZERO = 1;
  localparam integer SRC_CNT = 2;
  localparam [SRC_W-1:0] ONE_BASE = 1 << SRC_BASE;
  localparam [SRC_W-1:0] ONE_ZERO = 1 << SRC_ZERO;

  genvar slot;
  genvar way;
  genvar prior;
  genvar source;
  genvar entry;
  genvar pend;
  genvar flag;
  genvar choice;

  // ===========================================================================
  // Training, slot by slot on the table left by the slots before
  // ===========================================================================
  // Each slot sees its recorded entry and the ways of its allocation set as
  // the earlier slots of the job left them. The unit keeps its own copy of
  // the oldest job's loop fields, loaded from trn_loop_next as akb_train
  // loads its register, and beside it everything that depends on the job
  // alone: the key-free parts of the set and tag hashes and the compares
  // between slots. The chain of slots then starts from registers, and the
  // commit gates only the load of the pending write at its end. The table
  // that the chain starts from is the flops under the pending write of the
  // job before (akb_loop_table). The hashes take the key of the cycle
  // before, which a commit always shares: a key changes only at the end of a
  // drain, after a cycle in which no job was held or built.

  localparam integer SETS = ENTRIES / WAYS;
  localparam integer TO_LANE_W = 91;
  localparam integer TO_PC_LSB = 0;
  localparam integer TO_OFF_LSB = 43;
  localparam integer TO_TAKEN_LSB = 51;
  localparam integer TO_WRONG_LSB = 53;
  localparam integer TO_SV_LSB = 55;
  localparam integer TO_HIT_LSB = 57;
  localparam integer TO_ID_LSB = 59;
  localparam integer TO_CNT_LSB = 71;
  localparam integer TO_HART_BIT = 2 * TO_LANE_W;

  // ---------------------------------------------------------------------------
  // Job fields of the next cycle
  // ---------------------------------------------------------------------------
  wire                   loop_hart_nx = trn_loop_next[TO_HART_BIT];
  wire [  AKB_KEY_W-1:0] loop_key_nx = loop_hart_nx ? ctl_key1 : ctl_key0;
  wire [      SLOTS-1:0] loop_sv_nx;
  wire [      SLOTS-1:0] loop_taken_nx;
  wire [      SLOTS-1:0] loop_hit_nx;
  wire [      SLOTS-1:0] loop_alloc_nx;
  wire [SLOTS*TAG_W-1:0] loop_ptag_nx;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_next_job
      localparam integer LANE = slot / AKB_SLOTS;
      localparam integer PART = slot % AKB_SLOTS;
      localparam integer BASE = LANE * TO_LANE_W;

      wire [PC_W-1:0] pc = {
        trn_loop_next[BASE+TO_PC_LSB+:PC_W-AKB_OFF_W],
        trn_loop_next[BASE+TO_OFF_LSB+PART*AKB_OFF_W+:AKB_OFF_W]
      };

      assign loop_sv_nx[slot] = trn_loop_next[BASE+TO_SV_LSB+PART];
      assign loop_taken_nx[slot] = trn_loop_next[BASE+TO_TAKEN_LSB+PART];
      assign loop_hit_nx[slot] = trn_loop_next[BASE+TO_HIT_LSB+PART];
      assign loop_alloc_nx[slot] = trn_loop_next[BASE+TO_WRONG_LSB+PART];
      assign loop_id_nx[slot*ID_W+:ID_W] = trn_loop_next[BASE+TO_ID_LSB+PART*ID_W+:ID_W];
      assign loop_cnt_nx[slot*CNT_W+:CNT_W] = trn_loop_next[BASE+TO_CNT_LSB+PART*CNT_W+:CNT_W];
      assign loop_pset_nx[slot*SET_W+:SET_W] = akb_loop_set(pc, loop_key_nx, loop_hart_nx);
      assign loop_ptag_nx[slot*TAG_W+:TAG_W] = akb_loop_tag(pc, loop_key_nx, loop_hart_nx);
    end
  endgenerate

  // Pair compares, earlier slot j and later slot k at bit j * SLOTS + k
  reg     [SLOTS*SLOTS-1:0] loop_same_id_nx;
  reg     [SLOTS*SLOTS-1:0] loop_same_tag_nx;
  reg     [SLOTS*SLOTS-1:0] loop_same_pset_nx;
  reg     [SLOTS*SLOTS-1:0] loop_same_set_nx;
  reg     [SLOTS*SLOTS-1:0] loop_cnt_eq_nx;
  reg     [SLOTS*SLOTS-1:0] loop_cnt_ge_nx;
  reg     [      SLOTS-1:0] loop_cnt_zero_nx;
  reg     [SLOTS*SLOTS-1:0] loop_in_set_nx;
  integer                   early;
  integer                   late;

  always @(*) begin
    loop_same_id_nx   = {SLOTS * SLOTS{1'b0}};
    loop_same_tag_nx  = {SLOTS * SLOTS{1'b0}};
    loop_same_pset_nx = {SLOTS * SLOTS{1'b0}};
    loop_same_set_nx  = {SLOTS * SLOTS{1'b0}};
    loop_cnt_eq_nx    = {SLOTS * SLOTS{1'b0}};
    loop_cnt_ge_nx    = {SLOTS * SLOTS{1'b0}};
    loop_in_set_nx    = {SLOTS * SLOTS{1'b0}};
    for (late = 0; late < SLOTS; late = late + 1) begin
      loop_cnt_zero_nx[late] = (loop_cnt_nx[late*CNT_W+:CNT_W] == {CNT_W{1'b0}});
      for (early = 0; early < late; early = early + 1) begin
        loop_same_id_nx[early*SLOTS+late] =
            (loop_id_nx[early*ID_W+:ID_W] == loop_id_nx[late*ID_W+:ID_W]);
        loop_same_tag_nx[early*SLOTS+late] =
            (loop_ptag_nx[early*TAG_W+:TAG_W] == loop_ptag_nx[late*TAG_W+:TAG_W]);
        loop_same_pset_nx[early*SLOTS+late] =
            (loop_pset_nx[early*SET_W+:SET_W] == loop_pset_nx[late*SET_W+:SET_W]);
        loop_cnt_eq_nx[early*SLOTS+late] =
            (loop_cnt_nx[late*CNT_W+:CNT_W] == loop_cnt_nx[early*CNT_W+:CNT_W]);
        loop_cnt_ge_nx[early*SLOTS+late] =
            (loop_cnt_nx[late*CNT_W+:CNT_W] >= loop_cnt_nx[early*CNT_W+:CNT_W]);
        // Set of the earlier slot against the later slot's recorded id, and
        // the earlier slot's recorded id against the later slot's set
        loop_same_set_nx[early*SLOTS+late] =
            (loop_pset_nx[early*SET_W+:SET_W] == loop_id_nx[late*ID_W+WAY_W+:SET_W]);
        loop_in_set_nx[early*SLOTS+late] =
            (loop_id_nx[early*ID_W+WAY_W+:SET_W] == loop_pset_nx[late*SET_W+:SET_W]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job registers
  // ---------------------------------------------------------------------------
  // No reset, like the register in akb_train, because nothing is written
  // without a commit
  reg     [        SLOTS-1:0] loop_sv_tr;
  reg     [        SLOTS-1:0] loop_taken_tr;
  reg     [        SLOTS-1:0] loop_hit_tr;
  reg     [        SLOTS-1:0] loop_alloc_tr;
  reg     [SLOTS*ENTRIES-1:0] loop_hot_tr;
  reg     [  SLOTS*SLOTS-1:0] loop_same_id_tr;
  reg     [  SLOTS*SLOTS-1:0] loop_same_tag_tr;
  reg     [  SLOTS*SLOTS-1:0] loop_same_pset_tr;
  reg     [  SLOTS*SLOTS-1:0] loop_same_set_tr;
  reg     [  SLOTS*SLOTS-1:0] loop_in_set_tr;
  reg     [   SLOTS*SETS-1:0] loop_set_hot_tr;
  reg     [  SLOTS*SLOTS-1:0] loop_cnt_eq_tr;
  reg     [  SLOTS*SLOTS-1:0] loop_cnt_ge_tr;
  reg     [        SLOTS-1:0] loop_cnt_zero_tr;
  integer                     hot_slot;

  // The tag and the trip count of the recorded entry are read through
  // copies of the one-hot id of their own, to keep the load of each copy
  // low at the start of the chain. The attribute stops synthesis from
  // joining the equal registers again.
  (* keep *)
  reg     [SLOTS*ENTRIES-1:0] loop_hot_tag_tr;
  (* keep *)
  reg     [SLOTS*ENTRIES-1:0] loop_hot_trip_tr;

  always @(posedge clk) begin
    loop_sv_tr        <= loop_sv_nx;
    loop_taken_tr     <= loop_taken_nx;
    loop_hit_tr       <= loop_hit_nx;
    loop_alloc_tr     <= loop_alloc_nx;
    loop_id_tr        <= loop_id_nx;
    loop_cnt_tr       <= loop_cnt_nx;
    loop_pset_tr      <= loop_pset_nx;
    loop_ptag_tr      <= loop_ptag_nx;
    loop_same_id_tr   <= loop_same_id_nx;
    loop_same_tag_tr  <= loop_same_tag_nx;
    loop_same_pset_tr <= loop_same_pset_nx;
    loop_same_set_tr  <= loop_same_set_nx;
    loop_in_set_tr    <= loop_in_set_nx;
    loop_cnt_eq_tr    <= loop_cnt_eq_nx;
    loop_cnt_ge_tr    <= loop_cnt_ge_nx;
    loop_cnt_zero_tr  <= loop_cnt_zero_nx;
    for (hot_slot = 0; hot_slot < SLOTS; hot_slot = hot_slot + 1) begin
      loop_hot_tr[hot_slot*ENTRIES+:ENTRIES] <= {{(ENTRIES - 1) {1'b0}}, 1'b1}
          << loop_id_nx[hot_slot*ID_W+:ID_W];
      loop_hot_tag_tr[hot_slot*ENTRIES+:ENTRIES] <= {{(ENTRIES - 1) {1'b0}}, 1'b1}
          << loop_id_nx[hot_slot*ID_W+:ID_W];
      loop_hot_trip_tr[hot_slot*ENTRIES+:ENTRIES] <= {{(ENTRIES - 1) {1'b0}}, 1'b1}
          << loop_id_nx[hot_slot*ID_W+:ID_W];
      loop_set_hot_tr[hot_slot*SETS+:SETS] <= {{(SETS - 1) {1'b0}}, 1'b1}
          << loop_pset_nx[hot_slot*SET_W+:SET_W];
    end
  end

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_train
      wire [TAG_W-1:0] tag = loop_ptag_tr[slot*TAG_W+:TAG_W];
      wire [SET_W-1:0] set = loop_pset_tr[slot*SET_W+:SET_W];
      wire [SETS-1:0] set_hot = loop_set_hot_tr[slot*SETS+:SETS];
      wire [ID_W-1:0] id = loop_id_tr[slot*ID_W+:ID_W];
      wire [ENTRIES-1:0] hot = loop_hot_tr[slot*ENTRIES+:ENTRIES];
      wire [ENTRIES-1:0] hot_tag = loop_hot_tag_tr[slot*ENTRIES+:ENTRIES];
      wire [ENTRIES-1:0] hot_trip = loop_hot_trip_tr[slot*ENTRIES+:ENTRIES];
      wire [CNT_W-1:0] cnt = loop_cnt_tr[slot*CNT_W+:CNT_W];
      wire on = loop_sv_tr[slot];

      // Table flops, read through the one-hot copies of the id
      reg stored_valid;
      reg [TAG_W-1:0] stored_tag;
      reg stored_dir;
      reg [CNT_W-1:0] stored_trip;
      reg [CONF_W-1:0] stored_conf;
      integer index;

      always @(*) begin
        stored_valid = 1'b0;
        stored_tag   = {TAG_W{1'b0}};
        stored_dir   = 1'b0;
        stored_trip  = {CNT_W{1'b0}};
        stored_conf  = {CONF_W{1'b0}};
        for (index = 0; index < ENTRIES; index = index + 1) begin
          stored_valid = stored_valid | (hot[index] & loop_valid[index]);
          stored_tag   = stored_tag | ({TAG_W{hot_tag[index]}} & loop_tag[index*TAG_W+:TAG_W]);
          stored_dir   = stored_dir | (hot[index] & loop_dir[index]);
          stored_trip  = stored_trip | ({CNT_W{hot_trip[index]}} & loop_trip[index*CNT_W+:CNT_W]);
          stored_conf  = stored_conf | ({CONF_W{hot[index]}} & loop_conf[index*CONF_W+:CONF_W]);
        end
      end

      // Pending write of the recorded entry, beside the flop read
      wire [SLOTS-1:0] pend_hit = loop_pend_at_tr[slot*SLOTS+:SLOTS];
      wire [SLOTS-1:0] pend_same;
      wire [SLOTS-1:0] pend_eq;
      wire [SLOTS-1:0] pend_ge;

      // The trip compares of the pending write were made at its commit, one
      // for each trip source, and its source picks one
      for (pend = 0; pend < SLOTS; pend = pend + 1) begin : g_pend
        localparam integer AT = slot * SLOTS + pend;
        wire [SRC_W-1:0] src = loop_pend_src_tr[pend*SRC_W+:SRC_W];
        wire [SLOTS-1:0] cnt_eq = loop_pend_cnt_eq_tr[slot*SLOTS+:SLOTS];
        wire [SLOTS-1:0] cnt_ge = loop_pend_cnt_ge_tr[slot*SLOTS+:SLOTS];

        assign pend_same[pend] = (loop_pend_tag_tr[pend*TAG_W+:TAG_W] == tag);
        assign pend_eq[pend] = (src[SRC_BASE] & loop_pend_base_eq_tr[AT])
                             | (src[SRC_ZERO] & loop_cnt_zero_tr[slot])
                             | (|(src[SRC_CNT+:SLOTS] & cnt_eq));
        assign pend_ge[pend] = (src[SRC_BASE] & loop_pend_base_ge_tr[AT]) | src[SRC_ZERO]
                             | (|(src[SRC_CNT+:SLOTS] & cnt_ge));
      end

      wire [SLOTS-1:0] pend_last = akb_loop_last(pend_hit);
      wire [SLOTS-1:0] pend_placed = akb_loop_last(loop_pend_at_new_tr[slot*SLOTS+:SLOTS]);
      wire written = |pend_hit;
      wire placed = |pend_placed;

      // Table as it stands after the pending write
      wire base_valid = written | stored_valid;
      wire base_same = placed ? (|(pend_placed & pend_same)) : (stored_tag == tag);
      wire base_dir = written ? (|(pend_last & loop_pend_dir_tr)) : stored_dir;
      wire [CNT_W-1:0] pend_trip;
      wire [CONF_W-1:0] pend_conf;

      akb_onehot_mux #(
          .WIDTH(CNT_W),
          .WAYS (SLOTS)
      ) u_pend_trip (
          .mux_sel(pend_last),
          .mux_in (loop_pend_trip_tr),
          .mux_out(pend_trip)
      );

      akb_onehot_mux #(
          .WIDTH(CONF_W),
          .WAYS (SLOTS)
      ) u_pend_conf (
          .mux_sel(pend_last),
          .mux_in (loop_pend_conf_tr),
          .mux_out(pend_conf)
      );

      wire [ CNT_W-1:0] base_trip = written ? pend_trip : stored_trip;
      wire [CONF_W-1:0] base_conf = written ? pend_conf : stored_conf;
      wire [  WAYS-1:0] base_free;
      wire [  WAYS-1:0] base_weak;

      // The trip a slot sees is the stored one, zero after an allocation, or
      // the count of an earlier slot that moved it. The count is compared
      // with every one of them here, and the view carries only which one it
      // holds, to keep the trip compares off the chain of slots.
      wire [ SRC_W-1:0] src_eq;
      wire [ SRC_W-1:0] src_ge;

      // Trip of the recorded entry
      assign src_eq[SRC_BASE] = written ? (|(pend_last & pend_eq)) : (cnt == stored_trip);
      assign src_ge[SRC_BASE] = written ? (|(pend_last & pend_ge)) : (cnt >= stored_trip);
      assign src_eq[SRC_ZERO] = loop_cnt_zero_tr[slot];
      assign src_ge[SRC_ZERO] = 1'b1;

      for (source = 0; source < SLOTS; source = source + 1) begin : g_source
        if (source < slot) begin : g_earlier
          assign src_eq[SRC_CNT+source] = loop_cnt_eq_tr[source*SLOTS+slot];
          assign src_ge[SRC_CNT+source] = loop_cnt_ge_tr[source*SLOTS+slot];
        end else begin : g_later
          assign src_eq[SRC_CNT+source] = 1'b0;
          assign src_ge[SRC_CNT+source] = 1'b0;
        end
      end

      // Ways of the allocation set, read through the one-hot copy of the set
      // and laid under the pending write
      for (way = 0; way < WAYS; way = way + 1) begin : g_way
        wire [ SETS-1:0] valid_ways;
        wire [ SETS-1:0] weak_ways;
        wire [SLOTS-1:0] pend_way = loop_pend_way_tr[(slot*WAYS+way)*SLOTS+:SLOTS];

        for (entry = 0; entry < SETS; entry = entry + 1) begin : g_set
          assign valid_ways[entry] = loop_valid[entry*WAYS+way];
          assign weak_ways[entry]  = (loop_conf[(entry*WAYS+way)*CONF_W+:CONF_W] == {CONF_W{1'b0}});
        end

        wire [SLOTS-1:0] pend_way_last = akb_loop_last(pend_way);

        assign base_free[way] = ~(|pend_way) & ~|(set_hot & valid_ways);
        assign base_weak[way] = (|pend_way) ? (|(pend_way_last & loop_pend_weak_tr))
                                            : (|(set_hot & weak_ways));
      end

      // Writes of the earlier slots, oldest first, except the previous slot.
      // A way that an earlier slot allocated is neither free nor weak for a
      // later allocation.
      for (prior = 0; prior + 1 < slot; prior = prior + 1) begin : g_prior
        wire prior_new = g_train[prior].fresh;
        wire prior_hit = g_train[prior].we & ~prior_new;
        wire same_id = loop_same_id_tr[prior*SLOTS+slot];
        wire same_set = loop_same_set_tr[prior*SLOTS+slot];
        wire own_set = loop_same_pset_tr[prior*SLOTS+slot];
        wire [WAYS-1:0] prior_new_way = g_train[prior].new_way;
        wire [WAYS-1:0] id_way = {{(WAYS - 1) {1'b0}}, 1'b1} << id[WAY_W-1:0];
        wire same_entry = (prior_hit & same_id) | (same_set & (|(prior_new_way & id_way)));

        wire in_valid;
        wire in_same;
        wire in_dir;
        wire [CNT_W-1:0] in_trip;
        wire [SRC_W-1:0] in_src;
        wire [CONF_W-1:0] in_conf;
        wire [WAYS-1:0] in_free;
        wire [WAYS-1:0] in_weak;
        wire [WAYS-1:0] in_taken;

        if (prior == 0) begin : g_first
          assign in_valid = base_valid;
          assign in_same  = base_same;
          assign in_dir   = base_dir;
          assign in_trip  = base_trip;
          assign in_src   = ONE_BASE;
          assign in_conf  = base_conf;
          assign in_free  = base_free;
          assign in_weak  = base_weak;
          assign in_taken = {WAYS{1'b0}};
        end else begin : g_next
          assign in_valid = g_prior[prior-1].out_valid;
          assign in_same  = g_prior[prior-1].out_same;
          assign in_dir   = g_prior[prior-1].out_dir;
          assign in_trip  = g_prior[prior-1].out_trip;
          assign in_src   = g_prior[prior-1].out_src;
          assign in_conf  = g_prior[prior-1].out_conf;
          assign in_free  = g_prior[prior-1].out_free;
          assign in_weak  = g_prior[prior-1].out_weak;
          assign in_taken = g_prior[prior-1].out_taken;
        end

        wire out_valid = same_entry | in_valid;
        wire out_same = same_entry ? loop_same_tag_tr[prior*SLOTS+slot] : in_same;
        wire out_dir = same_entry ? g_train[prior].wdir : in_dir;
        wire [CNT_W-1:0] out_trip = same_entry ? g_train[prior].wtrip : in_trip;
        wire [SRC_W-1:0] out_src = same_entry ? g_train[prior].wsrc : in_src;
        wire [CONF_W-1:0] out_conf = same_entry ? g_train[prior].wconf : in_conf;
        wire [WAYS-1:0] out_free;
        wire [WAYS-1:0] out_weak;
        wire [WAYS-1:0] out_taken;

        for (way = 0; way < WAYS; way = way + 1) begin : g_prior_way
          localparam [WAY_W-1:0] WAY_ID = way;
          wire placed_here = prior_new_way[way] & own_set;
          wire here = (prior_hit & loop_in_set_tr[prior*SLOTS+slot] & (g_train[prior].id[WAY_W-1:0] == WAY_ID))
              | placed_here;
          assign out_taken[way] = in_taken[way] | placed_here;
          assign out_free[way]  = in_free[way] & ~here;
          assign out_weak[way]  = here ? g_train[prior].wweak : in_weak[way];
        end
      end

      // The slot is worked out for every effect that the previous slot can
      // have on its entry and allocation set (no write, an update with either
      // weak flag, an allocation in each way), and the outcome of the
      // previous slot picks one. This keeps one rule, not two, between the
      // outcomes of neighbouring slots.
      localparam integer CASES = (slot == 0) ? 1 : 3 + WAYS;
      localparam integer CASE_NONE = 0;
      localparam integer CASE_WEAK = 2;
      localparam integer CASE_WAY = 3;
      localparam integer OUT_W = 4 + ID_W + WAY_W + WAYS + CNT_W + CONF_W + SRC_W;

      wire [CASES-1:0] case_sel;
      wire [CASES-1:0] case_valid;
      wire [CASES-1:0] case_same;
      wire [CASES-1:0] case_dir;
      wire [CASES*CNT_W-1:0] case_trip;
      wire [CASES*SRC_W-1:0] case_src;
      wire [CASES*CONF_W-1:0] case_conf;
      wire [CASES*WAYS-1:0] case_free;
      wire [CASES*WAYS-1:0] case_weak;

      if (slot == 0) begin : g_cases_base
        assign case_sel   = 1'b1;
        assign case_valid = base_valid;
        assign case_same  = base_same;
        assign case_dir   = base_dir;
        assign case_trip  = base_trip;
        assign case_src   = ONE_BASE;
        assign case_conf  = base_conf;
        assign case_free  = base_free;
        assign case_weak  = base_weak;
      end else begin : g_cases_last
        localparam integer LAST = slot - 1;
        localparam integer AT = LAST * SLOTS + slot;

        // Table as the slots ahead of the previous one left it
        wire early_valid;
        wire early_same;
        wire early_dir;
        wire [CNT_W-1:0] early_trip;
        wire [SRC_W-1:0] early_src;
        wire [CONF_W-1:0] early_conf;
        wire [WAYS-1:0] early_free;
        wire [WAYS-1:0] early_weak;
        wire [WAYS-1:0] early_taken;

        if (slot < 2) begin : g_early_base
          assign early_valid = base_valid;
          assign early_same  = base_same;
          assign early_dir   = base_dir;
          assign early_trip  = base_trip;
          assign early_src   = ONE_BASE;
          assign early_conf  = base_conf;
          assign early_free  = base_free;
          assign early_weak  = base_weak;
          assign early_taken = {WAYS{1'b0}};
        end else begin : g_early_prior
          assign early_valid = g_prior[slot-2].out_valid;
          assign early_same  = g_prior[slot-2].out_same;
          assign early_dir   = g_prior[slot-2].out_dir;
          assign early_trip  = g_prior[slot-2].out_trip;
          assign early_src   = g_prior[slot-2].out_src;
          assign early_conf  = g_prior[slot-2].out_conf;
          assign early_free  = g_prior[slot-2].out_free;
          assign early_weak  = g_prior[slot-2].out_weak;
          assign early_taken = g_prior[slot-2].out_taken;
        end

        wire last_new = g_train[LAST].fresh;
        wire last_hit = g_train[LAST].we & ~last_new;
        wire last_weak = g_train[LAST].wweak;
        wire [WAYS-1:0] last_new_way = g_train[LAST].new_way;
        wire [WAYS-1:0] id_way = {{(WAYS - 1) {1'b0}}, 1'b1} << id[WAY_W-1:0];
        wire [WAYS-1:0] last_id_way = {{(WAYS - 1) {1'b0}}, 1'b1}
                                    << loop_id_tr[LAST*ID_W+:WAY_W];
        wire [WAYS-1:0] hit_here = {WAYS{loop_in_set_tr[AT]}} & last_id_way;
        wire [WAYS-1:0] open = ~early_taken;

        assign case_sel = {last_new_way, last_hit & last_weak, last_hit & ~last_weak,
                           ~g_train[LAST].we};

        // An update by the previous slot, worked out on this slot's entry.
        // It is used only when both slots hold one id, and then this view is
        // the one that the previous slot saw.
        wire [SRC_W-1:0] update_eq = g_train[LAST].src_eq;
        wire [SRC_W-1:0] update_ge = g_train[LAST].src_ge;
        wire update_at = |(early_src & update_eq);
        wire update_moved = (loop_taken_tr[LAST] != early_dir) & ~update_at;
        wire [SRC_W-1:0] update_src = update_moved
            ? ({{(SRC_W - 1) {1'b0}}, 1'b1} << (SRC_CNT + LAST)) : early_src;
        wire update_dir;
        wire [CNT_W-1:0] update_trip;
        wire [CONF_W-1:0] update_conf;

        /* verilator lint_off UNUSEDSIGNAL */
        wire update_we;
        wire update_new;
        wire [ID_W-1:0] update_wid;
        wire [WAY_W-1:0] update_way;
        wire [WAYS-1:0] update_new_way;
        wire update_weak;
        /* verilator lint_on UNUSEDSIGNAL */

        akb_loop_rule u_update (
            .loop_on         (1'b1),
            .loop_hit        (1'b1),
            .loop_alloc      (1'b0),
            .loop_taken      (loop_taken_tr[LAST]),
            .loop_cnt        (loop_cnt_tr[LAST*CNT_W+:CNT_W]),
            .loop_set        (loop_pset_tr[LAST*SET_W+:SET_W]),
            .loop_id         (loop_id_tr[LAST*ID_W+:ID_W]),
            .loop_entry_valid(1'b1),
            .loop_entry_same (1'b1),
            .loop_entry_dir  (early_dir),
            .loop_entry_trip (early_trip),
            .loop_at_trip    (update_at),
            .loop_reached    (|(early_src & update_ge)),
            .loop_entry_conf (early_conf),
            .loop_way_free   ({WAYS{1'b0}}),
            .loop_way_weak   ({WAYS{1'b0}}),
            .loop_we         (update_we),
            .loop_new        (update_new),
            .loop_wid        (update_wid),
            .loop_way        (update_way),
            .loop_new_way    (update_new_way),
            .loop_wweak      (update_weak),
            .loop_wdir       (update_dir),
            .loop_wtrip      (update_trip),
            .loop_wconf      (update_conf)
        );

        // No write
        assign case_valid[CASE_NONE] = early_valid;
        assign case_same[CASE_NONE] = early_same;
        assign case_dir[CASE_NONE] = early_dir;
        assign case_trip[CASE_NONE*CNT_W+:CNT_W] = early_trip;
        assign case_src[CASE_NONE*SRC_W+:SRC_W] = early_src;
        assign case_conf[CASE_NONE*CONF_W+:CONF_W] = early_conf;
        assign case_free[CASE_NONE*WAYS+:WAYS] = early_free & open;
        assign case_weak[CASE_NONE*WAYS+:WAYS] = early_weak & open;

        // Update, with the written weak flag clear and set
        for (flag = 0; flag < 2; flag = flag + 1) begin : g_case_update
          localparam integer CASE = CASE_WEAK - 1 + flag;
          wire same_entry = loop_same_id_tr[AT];

          assign case_valid[CASE] = same_entry | early_valid;
          assign case_same[CASE] = same_entry ? loop_same_tag_tr[AT] : early_same;
          assign case_dir[CASE] = same_entry ? update_dir : early_dir;
          assign case_trip[CASE*CNT_W+:CNT_W] = same_entry ? update_trip : early_trip;
          assign case_src[CASE*SRC_W+:SRC_W] = same_entry ? update_src : early_src;
          assign case_conf[CASE*CONF_W+:CONF_W] = same_entry ? update_conf : early_conf;
          assign case_free[CASE*WAYS+:WAYS] = early_free & ~hit_here & open;
          assign case_weak[CASE*WAYS+:WAYS] = ((hit_here & {WAYS{flag == 1}})
                                            | (early_weak & ~hit_here)) & open;
        end

        // Allocation in each way, which writes an entry of known contents
        for (way = 0; way < WAYS; way = way + 1) begin : g_case_alloc
          localparam integer CASE = CASE_WAY + way;
          wire same_entry = loop_same_set_tr[AT] & id_way[way];
          wire [WAYS-1:0] own_way = {WAYS{loop_same_pset_tr[AT]}}
                                 & ({{(WAYS - 1) {1'b0}}, 1'b1} << way);

          assign case_valid[CASE] = same_entry | early_valid;
          assign case_same[CASE] = same_entry ? loop_same_tag_tr[AT] : early_same;
          assign case_dir[CASE] = same_entry ? ~loop_taken_tr[LAST] : early_dir;
          assign case_trip[CASE*CNT_W+:CNT_W] = same_entry ? {CNT_W{1'b0}} : early_trip;
          assign case_src[CASE*SRC_W+:SRC_W] = same_entry ? ONE_ZERO : early_src;
          assign case_conf[CASE*CONF_W+:CONF_W] = same_entry ? {CONF_W{1'b0}} : early_conf;
          assign case_free[CASE*WAYS+:WAYS] = early_free & ~own_way & open;
          assign case_weak[CASE*WAYS+:WAYS] = early_weak & ~own_way & open;
        end
      end

      // Rule of this slot in each case
      wire [CASES*OUT_W-1:0] case_out;
      wire [OUT_W-1:0] pick;

      for (choice = 0; choice < CASES; choice = choice + 1) begin : g_case
        wire view_dir = case_dir[choice];
        wire [SRC_W-1:0] view_src = case_src[choice*SRC_W+:SRC_W];
        wire rule_we;
        wire rule_new;
        wire [ID_W-1:0] rule_wid;
        wire [WAY_W-1:0] rule_way;
        wire [WAYS-1:0] rule_new_way;
        wire rule_weak;
        wire rule_dir;
        wire [CNT_W-1:0] rule_trip;
        wire [CONF_W-1:0] rule_conf;

        wire at_trip = |(view_src & src_eq);
        wire reached_trip = |(view_src & src_ge);
        wire moved = (loop_taken_tr[slot] != view_dir) & ~at_trip;
        wire [SRC_W-1:0] rule_src = (~rule_we | rule_new) ? ONE_ZERO
                                   : moved ? ({{(SRC_W - 1) {1'b0}}, 1'b1} << (SRC_CNT + slot)) : view_src;

        akb_loop_rule u_rule (
            .loop_on         (on),
            .loop_hit        (loop_hit_tr[slot]),
            .loop_alloc      (loop_alloc_tr[slot]),
            .loop_taken      (loop_taken_tr[slot]),
            .loop_cnt        (cnt),
            .loop_set        (set),
            .loop_id         (id),
            .loop_entry_valid(case_valid[choice]),
            .loop_entry_same (case_same[choice]),
            .loop_entry_dir  (view_dir),
            .loop_entry_trip (case_trip[choice*CNT_W+:CNT_W]),
            .loop_at_trip    (at_trip),
            .loop_reached    (reached_trip),
            .loop_entry_conf (case_conf[choice*CONF_W+:CONF_W]),
            .loop_way_free   (case_free[choice*WAYS+:WAYS]),
            .loop_way_weak   (case_weak[choice*WAYS+:WAYS]),
            .loop_we         (rule_we),
            .loop_new        (rule_new),
            .loop_wid        (rule_wid),
            .loop_way        (rule_way),
            .loop_new_way    (rule_new_way),
            .loop_wweak      (rule_weak),
            .loop_wdir       (rule_dir),
            .loop_wtrip      (rule_trip),
            .loop_wconf      (rule_conf)
        );

        assign case_out[choice*OUT_W+:OUT_W] = {
          rule_we, rule_new, rule_wid, rule_way, rule_new_way,
          rule_weak, rule_dir, rule_trip, rule_conf, rule_src
        };
      end

      akb_onehot_mux #(
          .WIDTH(OUT_W),
          .WAYS (CASES)
      ) u_pick (
          .mux_sel(case_sel),
          .mux_in (case_out),
          .mux_out(pick)
      );

      // Outcome of this slot
      wire we;
      wire fresh;
      wire [ID_W-1:0] wid;
      wire [WAY_W-1:0] wway;
      wire [WAYS-1:0] new_way;
      // No slot follows the last one to read its weak flag
      /* verilator lint_off UNUSEDSIGNAL */
      wire wweak;
      /* verilator lint_on UNUSEDSIGNAL */
      wire wdir;
      wire [CNT_W-1:0] wtrip;
      wire [CONF_W-1:0] wconf;
      wire [SRC_W-1:0] wsrc;

      assign {we, fresh, wid, wway, new_way, wweak, wdir, wtrip, wconf, wsrc} = pick;
    end
  endgenerate

  // Write data of each slot. The pending write forms the trip from its
  // source and the id from the record, set and way, so the rule's trip and
  // id go only to the bound checker, which holds the two forms equal.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLOTS*CNT_W-1:0] loop_wtrip_tr;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_wdata
      assign loop_wdir_tr[slot] = g_train[slot].wdir;
      assign loop_wtrip_tr[slot*CNT_W+:CNT_W] = g_train[slot].wtrip;
      assign loop_wconf_tr[slot*CONF_W+:CONF_W] = g_train[slot].wconf;
    end
  endgenerate

  // Slot outcomes at the commit
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLOTS*ID_W-1:0] loop_wid_tr;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_outcome
      assign loop_we_tr[slot] = trn_loop_valid & g_train[slot].we;
      assign loop_new_tr[slot] = trn_loop_valid & g_train[slot].fresh;
      assign loop_wid_tr[slot*ID_W+:ID_W] = g_train[slot].wid;
      assign loop_wway_tr[slot*WAY_W+:WAY_W] = g_train[slot].wway;
      assign loop_alloc_way_tr[slot*WAYS+:WAYS] = {WAYS{trn_loop_valid}} & g_train[slot].new_way;
      assign loop_wsrc_tr[slot*SRC_W+:SRC_W] = g_train[slot].wsrc;
    end
  endgenerate

  // Views of the table that each slot starts from, for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       SLOTS-1:0] loop_base_valid_tr;
  wire [       SLOTS-1:0] loop_base_same_tr;
  wire [       SLOTS-1:0] loop_base_dir_tr;
  wire [ SLOTS*CNT_W-1:0] loop_base_trip_tr;
  wire [SLOTS*CONF_W-1:0] loop_base_conf_tr;
  wire [       SLOTS-1:0] loop_base_eq_tr;
  wire [       SLOTS-1:0] loop_base_ge_tr;
  wire [  SLOTS*WAYS-1:0] loop_base_free_tr;
  wire [  SLOTS*WAYS-1:0] loop_base_weak_tr;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_base
      assign loop_base_valid_tr[slot]               = g_train[slot].base_valid;
      assign loop_base_same_tr[slot]                = g_train[slot].base_same;
      assign loop_base_dir_tr[slot]                 = g_train[slot].base_dir;
      assign loop_base_trip_tr[slot*CNT_W+:CNT_W]   = g_train[slot].base_trip;
      assign loop_base_conf_tr[slot*CONF_W+:CONF_W] = g_train[slot].base_conf;
      assign loop_base_eq_tr[slot]                  = g_train[slot].src_eq[SRC_BASE];
      assign loop_base_ge_tr[slot]                  = g_train[slot].src_ge[SRC_BASE];
      assign loop_base_free_tr[slot*WAYS+:WAYS]     = g_train[slot].base_free;
      assign loop_base_weak_tr[slot*WAYS+:WAYS]     = g_train[slot].base_weak;
    end
  endgenerate


  // Base trip of each slot, the trip source SRC_BASE of its record
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_base_trip
      assign loop_base_trip_nx[slot*CNT_W+:CNT_W] = g_train[slot].base_trip;
    end
  endgenerate

endmodule
