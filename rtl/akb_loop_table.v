// =============================================================================
// akb_loop_table.v
// Loop table flops and their pending write
// =============================================================================

module akb_loop_table (
    input  wire         clk_tables,
    input  wire         rst_n,
    input  wire         ctl_sweep,
    input  wire         trn_loop_valid,
    // Slot outcomes of the job at the commit
    input  wire [  3:0] loop_we_tr,
    input  wire [  3:0] loop_new_tr,
    input  wire [ 23:0] loop_id_tr,
    input  wire [ 15:0] loop_pset_tr,
    input  wire [  7:0] loop_wway_tr,
    input  wire [ 15:0] loop_alloc_way_tr,
    input  wire [ 39:0] loop_ptag_tr,
    input  wire [  3:0] loop_wdir_tr,
    input  wire [ 23:0] loop_wsrc_tr,
    input  wire [ 39:0] loop_base_trip_nx,
    input  wire [ 39:0] loop_cnt_tr,
    input  wire [  7:0] loop_wconf_tr,
    // Readers of the next cycle
    input  wire [ 23:0] loop_id_nx,
    input  wire [ 15:0] loop_pset_nx,
    input  wire [ 39:0] loop_cnt_nx,
    input  wire [ 15:0] loop_set_next_p1,
    // Table flops
    output wire [ 63:0] loop_valid,
    output wire [639:0] loop_tag,
    output wire [ 63:0] loop_dir,
    output wire [639:0] loop_trip,
    output wire [127:0] loop_conf,
    // Pending write
    output reg  [ 39:0] loop_pend_tag_tr,
    output reg  [  3:0] loop_pend_dir_tr,
    output reg  [ 23:0] loop_pend_src_tr,
    output reg  [  7:0] loop_pend_conf_tr,
    output reg  [ 15:0] loop_pend_base_eq_tr,
    output reg  [ 15:0] loop_pend_base_ge_tr,
    output reg  [ 15:0] loop_pend_cnt_eq_tr,
    output reg  [ 15:0] loop_pend_cnt_ge_tr,
    output wire [ 39:0] loop_pend_trip_tr,
    output wire [  3:0] loop_pend_sure_tr,
    output wire [  3:0] loop_pend_weak_tr,
    // Entries of the next readers that the pending write holds
    output wire [ 15:0] loop_pend_at_tr,
    output wire [ 15:0] loop_pend_at_new_tr,
    output wire [ 63:0] loop_pend_way_tr,
    output wire [ 63:0] loop_pend_look_p2,
    output wire [ 63:0] loop_pend_look_new_p2
);

  // Shared definitions, not all of which are used here
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "akb_defs.vh"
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
  localparam [CONF_W-1:0] CONF_MAX = {CONF_W{1'b1}};

  // Trip sources of a training view, one-hot
  localparam integer SRC_W = SLOTS + 2;
  localparam integer SRC_BASE = 0;
  localparam integer SRC_CNT = 2;

  genvar slot;
  genvar way;
  genvar entry;
  genvar pend;
  genvar reader_slot;

  // ===========================================================================
  // Pending write fields
  // ===========================================================================
  // A job's writes reach the table flops one cycle after its commit, from the
  // pending write register, to keep the last-writer decode of every entry off
  // the training chain. Each reader of that cycle (the P2 compare and the
  // next job's chain) lays the pending write over the entries it reads, so
  // the table looks written at the commit. Which entries of the next readers
  // the write holds is formed from registers loaded with it, so the overlay
  // starts beside the flop read.

  // One record per slot. A slot keeps its recorded id, its allocation set and
  // way, and the source of its trip (akb_loop_train), from which the written
  // id and trip are formed.
  reg  [      SLOTS-1:0] loop_pend_we_tr;
  reg  [      SLOTS-1:0] loop_pend_new_tr;
  reg  [ SLOTS*ID_W-1:0] loop_pend_rec_tr;
  reg  [SLOTS*SET_W-1:0] loop_pend_set_tr;
  reg  [SLOTS*WAY_W-1:0] loop_pend_wway_tr;
  reg  [SLOTS*CNT_W-1:0] loop_pend_base_tr;
  reg  [SLOTS*CNT_W-1:0] loop_pend_cnt_tr;
  wire [ SLOTS*ID_W-1:0] loop_pend_id_tr;

  generate
    for (pend = 0; pend < SLOTS; pend = pend + 1) begin : g_pend_fields
      wire [ SRC_W-1:0] src = loop_pend_src_tr[pend*SRC_W+:SRC_W];

      // The source is one-hot, and zero for an allocation
      wire [ CNT_W-1:0] trip_base = {CNT_W{src[SRC_BASE]}} & loop_pend_base_tr[pend*CNT_W+:CNT_W];
      wire [ CNT_W-1:0] trip_count;
      wire [ CNT_W-1:0] trip = trip_base | trip_count;
      wire [CONF_W-1:0] conf = loop_pend_conf_tr[pend*CONF_W+:CONF_W];

      akb_onehot_mux #(
          .WIDTH(CNT_W),
          .WAYS (SLOTS)
      ) u_trip_count (
          .mux_sel(src[SRC_CNT+:SLOTS]),
          .mux_in (loop_pend_cnt_tr),
          .mux_out(trip_count)
      );

      assign loop_pend_id_tr[pend*ID_W+:ID_W] = loop_pend_new_tr[pend]
          ? {loop_pend_set_tr[pend*SET_W+:SET_W], loop_pend_wway_tr[pend*WAY_W+:WAY_W]}
          : loop_pend_rec_tr[pend*ID_W+:ID_W];
      assign loop_pend_trip_tr[pend*CNT_W+:CNT_W] = trip;
      assign loop_pend_sure_tr[pend] = (conf == CONF_MAX) & (|trip);
      assign loop_pend_weak_tr[pend] = (conf == {CONF_W{1'b0}});
    end
  endgenerate

  // ===========================================================================
  // Pending write
  // ===========================================================================
  // The register runs on the table clock, and reset and the sweep drop it
  // together with the table. The reader flags are worked out for the job and
  // the P2 sets of the next cycle, which is always a table clock cycle: a
  // commit holds a job in the buffer, so the drain that leaves LOOP level
  // ends one cycle later at the earliest. The bound checker asserts this.

  // Compares of each slot with the readers of the next cycle. They take no
  // outcome of the chain, because a hit writes its recorded id and an
  // allocation its set and way. The outcomes load beside them as one-hot
  // ways of each slot, hits and allocations apart, and meet the compares in
  // the next cycle, so the chain ends at a few flops per slot and not at
  // every reader flag.
  wire    [      SLOTS-1:0] loop_update_tr = loop_we_tr & ~loop_new_tr;
  reg     [ SLOTS*WAYS-1:0] loop_hit_way_nx;
  reg     [ SLOTS*WAYS-1:0] loop_new_way_nx;
  reg     [ SLOTS*WAYS-1:0] loop_reader_way_nx;
  reg     [SLOTS*SLOTS-1:0] loop_rec_at_nx;
  reg     [SLOTS*SLOTS-1:0] loop_set_at_nx;
  reg     [SLOTS*SLOTS-1:0] loop_rec_way_nx;
  reg     [SLOTS*SLOTS-1:0] loop_set_way_nx;
  reg     [SLOTS*SLOTS-1:0] loop_rec_look_nx;
  reg     [SLOTS*SLOTS-1:0] loop_set_look_nx;
  integer                   writer;
  integer                   reader;
  integer                   way_index;

  always @(*) begin
    for (writer = 0; writer < SLOTS; writer = writer + 1) begin
      for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin
        loop_hit_way_nx[writer*WAYS+way_index] = loop_update_tr[writer]
            & (loop_id_tr[writer*ID_W+:WAY_W] == way_index[WAY_W-1:0]);
        loop_new_way_nx[writer*WAYS+way_index] = loop_alloc_way_tr[writer*WAYS+way_index];
      end
    end
    for (reader = 0; reader < SLOTS; reader = reader + 1) begin
      for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin
        loop_reader_way_nx[reader*WAYS+way_index] =
            (loop_id_nx[reader*ID_W+:WAY_W] == way_index[WAY_W-1:0]);
      end
      for (writer = 0; writer < SLOTS; writer = writer + 1) begin
        loop_rec_at_nx[reader*SLOTS+writer] =
            (loop_id_tr[writer*ID_W+:ID_W] == loop_id_nx[reader*ID_W+:ID_W]);
        loop_set_at_nx[reader*SLOTS+writer] =
            (loop_pset_tr[writer*SET_W+:SET_W] == loop_id_nx[reader*ID_W+WAY_W+:SET_W]);
        loop_rec_way_nx[reader*SLOTS+writer] =
            (loop_id_tr[writer*ID_W+WAY_W+:SET_W] == loop_pset_nx[reader*SET_W+:SET_W]);
        loop_set_way_nx[reader*SLOTS+writer] =
            (loop_pset_tr[writer*SET_W+:SET_W] == loop_pset_nx[reader*SET_W+:SET_W]);
        loop_rec_look_nx[reader*SLOTS+writer] =
            (loop_id_tr[writer*ID_W+WAY_W+:SET_W] == loop_set_next_p1[reader*SET_W+:SET_W]);
        loop_set_look_nx[reader*SLOTS+writer] =
            (loop_pset_tr[writer*SET_W+:SET_W] == loop_set_next_p1[reader*SET_W+:SET_W]);
      end
    end
  end

  reg     [      SLOTS-1:0] loop_hit_tr;
  reg     [ SLOTS*WAYS-1:0] loop_hit_way_tr;
  reg     [ SLOTS*WAYS-1:0] loop_new_way_tr;
  reg     [ SLOTS*WAYS-1:0] loop_reader_way_tr;
  reg     [SLOTS*SLOTS-1:0] loop_rec_at_tr;
  reg     [SLOTS*SLOTS-1:0] loop_set_at_tr;
  reg     [SLOTS*SLOTS-1:0] loop_rec_way_tr;
  reg     [SLOTS*SLOTS-1:0] loop_set_way_tr;
  reg     [SLOTS*SLOTS-1:0] loop_rec_look_p2;
  reg     [SLOTS*SLOTS-1:0] loop_set_look_p2;

  // Counts of the next job against every trip source of this one, reader
  // slot k and source slot j at bit k * SLOTS + j
  reg     [SLOTS*SLOTS-1:0] loop_trip_base_eq_nx;
  reg     [SLOTS*SLOTS-1:0] loop_trip_base_ge_nx;
  reg     [SLOTS*SLOTS-1:0] loop_trip_cnt_eq_nx;
  reg     [SLOTS*SLOTS-1:0] loop_trip_cnt_ge_nx;

  integer                   count_slot;
  integer                   source_slot;

  always @(*) begin
    for (count_slot = 0; count_slot < SLOTS; count_slot = count_slot + 1) begin
      for (source_slot = 0; source_slot < SLOTS; source_slot = source_slot + 1) begin
        loop_trip_base_eq_nx[count_slot*SLOTS+source_slot] =
            (loop_cnt_nx[count_slot*CNT_W+:CNT_W] == loop_base_trip_nx[source_slot*CNT_W+:CNT_W]);
        loop_trip_base_ge_nx[count_slot*SLOTS+source_slot] =
            (loop_cnt_nx[count_slot*CNT_W+:CNT_W] >= loop_base_trip_nx[source_slot*CNT_W+:CNT_W]);
        loop_trip_cnt_eq_nx[count_slot*SLOTS+source_slot] =
            (loop_cnt_nx[count_slot*CNT_W+:CNT_W] == loop_cnt_tr[source_slot*CNT_W+:CNT_W]);
        loop_trip_cnt_ge_nx[count_slot*SLOTS+source_slot] =
            (loop_cnt_nx[count_slot*CNT_W+:CNT_W] >= loop_cnt_tr[source_slot*CNT_W+:CNT_W]);
      end
    end
  end

  always @(posedge clk_tables or negedge rst_n) begin
    if (!rst_n) begin
      loop_pend_we_tr    <= {SLOTS{1'b0}};
      loop_hit_tr        <= {SLOTS{1'b0}};
      loop_hit_way_tr    <= {SLOTS * WAYS{1'b0}};
      loop_new_way_tr    <= {SLOTS * WAYS{1'b0}};
      loop_reader_way_tr <= {SLOTS * WAYS{1'b0}};
      loop_rec_at_tr     <= {SLOTS * SLOTS{1'b0}};
      loop_set_at_tr     <= {SLOTS * SLOTS{1'b0}};
      loop_rec_way_tr    <= {SLOTS * SLOTS{1'b0}};
      loop_set_way_tr    <= {SLOTS * SLOTS{1'b0}};
      loop_rec_look_p2   <= {SLOTS * SLOTS{1'b0}};
      loop_set_look_p2   <= {SLOTS * SLOTS{1'b0}};
    end else if (ctl_sweep) begin
      loop_pend_we_tr    <= {SLOTS{1'b0}};
      loop_hit_tr        <= {SLOTS{1'b0}};
      loop_hit_way_tr    <= {SLOTS * WAYS{1'b0}};
      loop_new_way_tr    <= {SLOTS * WAYS{1'b0}};
      loop_reader_way_tr <= {SLOTS * WAYS{1'b0}};
      loop_rec_at_tr     <= {SLOTS * SLOTS{1'b0}};
      loop_set_at_tr     <= {SLOTS * SLOTS{1'b0}};
      loop_rec_way_tr    <= {SLOTS * SLOTS{1'b0}};
      loop_set_way_tr    <= {SLOTS * SLOTS{1'b0}};
      loop_rec_look_p2   <= {SLOTS * SLOTS{1'b0}};
      loop_set_look_p2   <= {SLOTS * SLOTS{1'b0}};
    end else begin
      loop_pend_we_tr    <= loop_we_tr;
      loop_hit_tr        <= loop_update_tr;
      loop_hit_way_tr    <= loop_hit_way_nx;
      loop_new_way_tr    <= loop_new_way_nx;
      loop_reader_way_tr <= loop_reader_way_nx;
      loop_rec_at_tr     <= loop_rec_at_nx;
      loop_set_at_tr     <= loop_set_at_nx;
      loop_rec_way_tr    <= loop_rec_way_nx;
      loop_set_way_tr    <= loop_set_way_nx;
      loop_rec_look_p2   <= loop_rec_look_nx;
      loop_set_look_p2   <= loop_set_look_nx;
    end
  end

  always @(posedge clk_tables) begin
    if (trn_loop_valid) begin
      loop_pend_new_tr <= loop_new_tr;
      loop_pend_rec_tr <= loop_id_tr;
      loop_pend_set_tr <= loop_pset_tr;
      loop_pend_wway_tr <= loop_wway_tr;
      loop_pend_tag_tr <= loop_ptag_tr;
      loop_pend_dir_tr <= loop_wdir_tr;
      loop_pend_src_tr <= loop_wsrc_tr;
      loop_pend_base_tr <= loop_base_trip_nx;
      loop_pend_cnt_tr <= loop_cnt_tr;
      loop_pend_conf_tr <= loop_wconf_tr;
      loop_pend_base_eq_tr <= loop_trip_base_eq_nx;
      loop_pend_base_ge_tr <= loop_trip_base_ge_nx;
      loop_pend_cnt_eq_tr <= loop_trip_cnt_eq_nx;
      loop_pend_cnt_ge_tr <= loop_trip_cnt_ge_nx;
    end
  end

  // Reader flags
  generate
    for (reader_slot = 0; reader_slot < SLOTS; reader_slot = reader_slot + 1) begin : g_reader
      for (pend = 0; pend < SLOTS; pend = pend + 1) begin : g_writer
        localparam integer AT = reader_slot * SLOTS + pend;
        wire [WAYS-1:0] hit_way = loop_hit_way_tr[pend*WAYS+:WAYS];
        wire [WAYS-1:0] new_way = loop_new_way_tr[pend*WAYS+:WAYS];
        wire at_new = loop_set_at_tr[AT]
                    & (|(new_way & loop_reader_way_tr[reader_slot*WAYS+:WAYS]));

        assign loop_pend_at_new_tr[AT] = at_new;
        assign loop_pend_at_tr[AT] = (loop_hit_tr[pend] & loop_rec_at_tr[AT]) | at_new;

        for (way = 0; way < WAYS; way = way + 1) begin : g_way
          localparam integer BIT = (reader_slot * WAYS + way) * SLOTS + pend;
          wire look_new = new_way[way] & loop_set_look_p2[AT];

          assign loop_pend_way_tr[BIT] = (hit_way[way] & loop_rec_way_tr[AT])
                                       | (new_way[way] & loop_set_way_tr[AT]);
          assign loop_pend_look_new_p2[BIT] = look_new;
          assign loop_pend_look_p2[BIT] = (hit_way[way] & loop_rec_look_p2[AT]) | look_new;
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Table update
  // ===========================================================================
  // The last pending slot that writes an entry wins, because each slot was
  // worked out on the result of the slots before it. A hit finds the tag it
  // would write, so only an allocation writes one. Reset and the whole sweep
  // clear every field, which leaves the same table as a clear at the start
  // because no job runs during a sweep.

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      localparam [ID_W-1:0] ENTRY_ID = entry;

      wire [SLOTS-1:0] sel;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_sel
        assign sel[slot] = loop_pend_we_tr[slot] & (loop_pend_id_tr[slot*ID_W+:ID_W] == ENTRY_ID);
      end

      wire [ SLOTS-1:0] pick = akb_loop_last(sel);
      wire [ SLOTS-1:0] tag_pick = akb_loop_last(sel & loop_pend_new_tr);
      wire [ TAG_W-1:0] pick_tag;
      wire [ CNT_W-1:0] pick_trip;
      wire [CONF_W-1:0] pick_conf;

      akb_onehot_mux #(
          .WIDTH(TAG_W),
          .WAYS (SLOTS)
      ) u_pick_tag (
          .mux_sel(tag_pick),
          .mux_in (loop_pend_tag_tr),
          .mux_out(pick_tag)
      );

      akb_onehot_mux #(
          .WIDTH(CNT_W),
          .WAYS (SLOTS)
      ) u_pick_trip (
          .mux_sel(pick),
          .mux_in (loop_pend_trip_tr),
          .mux_out(pick_trip)
      );

      akb_onehot_mux #(
          .WIDTH(CONF_W),
          .WAYS (SLOTS)
      ) u_pick_conf (
          .mux_sel(pick),
          .mux_in (loop_pend_conf_tr),
          .mux_out(pick_conf)
      );

      reg              loop_valid_q;
      reg [ TAG_W-1:0] loop_tag_q;
      reg              loop_dir_q;
      reg [ CNT_W-1:0] loop_trip_q;
      reg [CONF_W-1:0] loop_conf_q;

      always @(posedge clk_tables or negedge rst_n) begin
        if (!rst_n) begin
          loop_valid_q <= 1'b0;
          loop_tag_q   <= {TAG_W{1'b0}};
          loop_dir_q   <= 1'b0;
          loop_trip_q  <= {CNT_W{1'b0}};
          loop_conf_q  <= {CONF_W{1'b0}};
        end else if (ctl_sweep) begin
          loop_valid_q <= 1'b0;
          loop_tag_q   <= {TAG_W{1'b0}};
          loop_dir_q   <= 1'b0;
          loop_trip_q  <= {CNT_W{1'b0}};
          loop_conf_q  <= {CONF_W{1'b0}};
        end else if (|sel) begin
          loop_valid_q <= 1'b1;
          if (|tag_pick) loop_tag_q <= pick_tag;
          loop_dir_q  <= |(pick & loop_pend_dir_tr);
          loop_trip_q <= pick_trip;
          loop_conf_q <= pick_conf;
        end
      end

      assign loop_valid[entry]               = loop_valid_q;
      assign loop_tag[entry*TAG_W+:TAG_W]    = loop_tag_q;
      assign loop_dir[entry]                 = loop_dir_q;
      assign loop_trip[entry*CNT_W+:CNT_W]   = loop_trip_q;
      assign loop_conf[entry*CONF_W+:CONF_W] = loop_conf_q;
    end
  endgenerate

endmodule
