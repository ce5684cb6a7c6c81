// =============================================================================
// akb_loop_rule.v
// Loop training rule for one slot
// =============================================================================

module akb_loop_rule (
    input  wire       loop_on,
    input  wire       loop_hit,
    input  wire       loop_alloc,
    input  wire       loop_taken,
    input  wire [9:0] loop_cnt,
    input  wire [3:0] loop_set,
    input  wire [5:0] loop_id,
    input  wire       loop_entry_valid,
    input  wire       loop_entry_same,
    input  wire       loop_entry_dir,
    input  wire [9:0] loop_entry_trip,
    input  wire [1:0] loop_entry_conf,
    input  wire       loop_at_trip,
    input  wire       loop_reached,
    input  wire [3:0] loop_way_free,
    input  wire [3:0] loop_way_weak,
    output wire       loop_we,
    output wire       loop_new,
    output wire [5:0] loop_wid,
    output wire [1:0] loop_way,
    output wire [3:0] loop_new_way,
    output wire       loop_wweak,
    output wire       loop_wdir,
    output wire [9:0] loop_wtrip,
    output wire [1:0] loop_wconf
);

  // Shared definitions, not all of which are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "akb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WAYS = AKB_LOOP_WAYS;
  localparam [AKB_LOOP_CONF_W-1:0] CONF_MAX = {AKB_LOOP_CONF_W{1'b1}};

  // ---------------------------------------------------------------------------
  // Recorded hit
  // ---------------------------------------------------------------------------

  // The caller compares the entry tag and trip with the slot's tag and count
  wire loop_update = loop_on & loop_hit & loop_entry_valid & loop_entry_same;
  wire loop_other = (loop_taken != loop_entry_dir);

  reg [AKB_LOOP_CNT_W-1:0] loop_next_trip;
  reg [AKB_LOOP_CONF_W-1:0] loop_next_conf;

  always @(*) begin
    loop_next_trip = loop_entry_trip;
    loop_next_conf = loop_entry_conf;
    if (loop_other && loop_at_trip) begin
      if (loop_entry_conf != CONF_MAX) begin
        loop_next_conf = loop_entry_conf + 1'b1;
      end
    end else if (loop_other) begin
      loop_next_trip = loop_cnt;
      loop_next_conf = {AKB_LOOP_CONF_W{1'b0}};
    end else if (loop_reached) begin
      loop_next_conf = {AKB_LOOP_CONF_W{1'b0}};
    end
  end

  // ---------------------------------------------------------------------------
  // Allocation way
  // ---------------------------------------------------------------------------

  // The ways are picked one-hot, because the later slots of the job and the
  // pending write compare them with ways of their own
  reg     [ WAYS-1:0] loop_free_hot;
  reg     [ WAYS-1:0] loop_weak_hot;
  reg                 loop_free_seen;
  reg                 loop_weak_seen;
  integer             way;

  always @(*) begin
    loop_free_seen = 1'b0;
    loop_weak_seen = 1'b0;
    for (way = 0; way < WAYS; way = way + 1) begin
      loop_free_hot[way] = loop_way_free[way] & ~loop_free_seen;
      loop_weak_hot[way] = loop_way_weak[way] & ~loop_weak_seen;
      loop_free_seen     = loop_free_seen | loop_way_free[way];
      loop_weak_seen     = loop_weak_seen | loop_way_weak[way];
    end
  end

  wire [WAYS-1:0] loop_way_hot = (|loop_way_free) ? loop_free_hot : loop_weak_hot;

  wire loop_found = (|loop_way_free) | (|loop_way_weak);
  wire loop_allocate = loop_on & ~loop_hit & loop_alloc & loop_found;

  // ---------------------------------------------------------------------------
  // Entry write
  // ---------------------------------------------------------------------------
  // An allocation writes the new tag, so the caller takes the tag of the
  // slot and sets valid for every write.

  assign loop_way   = {loop_way_hot[3] | loop_way_hot[2], loop_way_hot[3] | loop_way_hot[1]};
  assign loop_we    = loop_update | loop_allocate;
  assign loop_new   = loop_allocate;
  assign loop_wid   = loop_update ? loop_id : {loop_set, loop_way};
  assign loop_wdir  = loop_update ? loop_entry_dir : ~loop_taken;
  assign loop_wtrip = loop_update ? loop_next_trip : {AKB_LOOP_CNT_W{1'b0}};
  assign loop_wconf = loop_update ? loop_next_conf : {AKB_LOOP_CONF_W{1'b0}};

  // Allocated way and zero written confidence, formed beside the write data
  // for the later slots of the job
  assign loop_new_way = {WAYS{loop_allocate}} & loop_way_hot;
  assign loop_wweak   = ~loop_update | (loop_other ? ~loop_at_trip
                                                   : (loop_reached | (loop_entry_conf == {AKB_LOOP_CONF_W{1'b0}})));

endmodule
