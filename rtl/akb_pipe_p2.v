// =============================================================================
// akb_pipe_p2.v
// P2 and P3 block registers of one lane, P2 compares
// =============================================================================

module akb_pipe_p2 (
    input  wire        clk,
    input  wire [ 1:0] pipe_slot_valid_p1,
    input  wire [ 7:0] pipe_slot_off_p1,
    input  wire [ 5:0] pipe_slot_type_p1,
    input  wire [ 1:0] pipe_slot_cmp_p1,
    input  wire [ 1:0] pipe_reach_p1,
    input  wire [ 1:0] pipe_taken_p1,
    input  wire        pipe_end_p1,
    input  wire [ 1:0] pipe_btb_dir_p1,
    input  wire [46:0] pipe_target0_p1,
    input  wire [46:0] pipe_target1_p1,
    input  wire [46:0] pipe_fall_p1,
    input  wire [46:0] pipe_next_pc_p1,
    input  wire [42:0] pipe_seq_p1,
    input  wire        btb_hit_p1,
    input  wire [ 1:0] btb_way_p1,
    input  wire [ 3:0] btb_valid_ways_p1,
    input  wire [63:0] btb_entry_p1,
    output reg  [ 1:0] pipe_slot_valid_p3,
    output reg  [ 7:0] pipe_slot_off_p3,
    output reg  [ 5:0] pipe_slot_type_p3,
    output reg  [ 1:0] pipe_slot_cmp_p3,
    output reg  [ 1:0] pipe_p1_reach_p3,
    output reg  [ 1:0] pipe_p1_taken_p3,
    output reg         pipe_end_p3,
    output reg  [ 1:0] pipe_btb_dir_p3,
    output reg  [46:0] pipe_target0_p3,
    output reg  [46:0] pipe_target1_p3,
    output reg  [46:0] pipe_fall_p3,
    output reg  [46:0] pipe_p1_next_p3,
    output reg  [42:0] pipe_seq_p3,
    output reg         pipe_btb_hit_p3,
    output reg  [ 1:0] pipe_btb_way_p3,
    output reg  [ 3:0] pipe_btb_valid_ways_p3,
    output reg  [63:0] pipe_btb_entry_p3,
    output reg  [ 3:0] pipe_eq_p3,
    output reg  [ 7:0] pipe_last_off_p3,
    output reg  [ 1:0] pipe_cross_p3
);

  // The shared definitions hold far more than this module uses.
  // verilator lint_off UNUSEDPARAM
  `include "akb_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer EQ_T0 = 0;
  localparam integer EQ_T1 = 1;
  localparam integer EQ_FALL = 2;
  localparam integer EQ_SEQ = 3;

  // --------------------------------------------------------------------------
  // P2 registers
  // --------------------------------------------------------------------------
  reg [             1:0] pipe_slot_valid_p2;
  reg [             7:0] pipe_slot_off_p2;
  reg [             5:0] pipe_slot_type_p2;
  reg [             1:0] pipe_slot_cmp_p2;
  reg [             1:0] pipe_p1_reach_p2;
  reg [             1:0] pipe_p1_taken_p2;
  reg                    pipe_end_p2;
  reg [             1:0] pipe_btb_dir_p2;
  reg [    AKB_PC_W-1:0] pipe_target0_p2;
  reg [    AKB_PC_W-1:0] pipe_target1_p2;
  reg [    AKB_PC_W-1:0] pipe_fall_p2;
  reg [    AKB_PC_W-1:0] pipe_p1_next_p2;
  reg [AKB_REGION_W-1:0] pipe_seq_p2;
  reg                    pipe_btb_hit_p2;
  reg [             1:0] pipe_btb_way_p2;
  reg [             3:0] pipe_btb_valid_ways_p2;
  reg [            63:0] pipe_btb_entry_p2;

  always @(posedge clk) begin
    pipe_slot_valid_p2     <= pipe_slot_valid_p1;
    pipe_slot_off_p2       <= pipe_slot_off_p1;
    pipe_slot_type_p2      <= pipe_slot_type_p1;
    pipe_slot_cmp_p2       <= pipe_slot_cmp_p1;
    pipe_p1_reach_p2       <= pipe_reach_p1;
    pipe_p1_taken_p2       <= pipe_taken_p1;
    pipe_end_p2            <= pipe_end_p1;
    pipe_btb_dir_p2        <= pipe_btb_dir_p1;
    pipe_target0_p2        <= pipe_target0_p1;
    pipe_target1_p2        <= pipe_target1_p1;
    pipe_fall_p2           <= pipe_fall_p1;
    pipe_p1_next_p2        <= pipe_next_pc_p1;
    pipe_seq_p2            <= pipe_seq_p1;
    pipe_btb_hit_p2        <= btb_hit_p1;
    pipe_btb_way_p2        <= btb_way_p1;
    pipe_btb_valid_ways_p2 <= btb_valid_ways_p1;
    pipe_btb_entry_p2      <= btb_entry_p1;
  end

  // --------------------------------------------------------------------------
  // Candidate compares
  // --------------------------------------------------------------------------
  // Each P3 next-PC candidate known now is compared with the P1 next PC here,
  // to keep the comparators out of the path from the final sum.
  wire [3:0] pipe_eq_p2;

  assign pipe_eq_p2[EQ_T0]   = (pipe_target0_p2 == pipe_p1_next_p2);
  assign pipe_eq_p2[EQ_T1]   = (pipe_target1_p2 == pipe_p1_next_p2);
  assign pipe_eq_p2[EQ_FALL] = (pipe_fall_p2 == pipe_p1_next_p2);
  assign pipe_eq_p2[EQ_SEQ]  = ({pipe_seq_p2, {AKB_OFF_W{1'b0}}} == pipe_p1_next_p2);

  // --------------------------------------------------------------------------
  // Last halfword of each slot
  // --------------------------------------------------------------------------
  // A 4-byte slot at offset 15 keeps end 15 and sets cross instead.
  reg [7:0] pipe_last_off_p2;
  reg [1:0] pipe_cross_p2;

  integer s;
  always @(*) begin
    for (s = 0; s < AKB_SLOTS; s = s + 1) begin
      pipe_cross_p2[s] = ~pipe_slot_cmp_p2[s] & (&pipe_slot_off_p2[s*AKB_OFF_W+:AKB_OFF_W]);
      if (pipe_slot_cmp_p2[s] | pipe_cross_p2[s]) begin
        pipe_last_off_p2[s*AKB_OFF_W+:AKB_OFF_W] = pipe_slot_off_p2[s*AKB_OFF_W+:AKB_OFF_W];
      end else begin
        pipe_last_off_p2[s*AKB_OFF_W+:AKB_OFF_W] = pipe_slot_off_p2[s*AKB_OFF_W+:AKB_OFF_W]
                                                 + {{(AKB_OFF_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // --------------------------------------------------------------------------
  // P3 registers
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    pipe_slot_valid_p3     <= pipe_slot_valid_p2;
    pipe_slot_off_p3       <= pipe_slot_off_p2;
    pipe_slot_type_p3      <= pipe_slot_type_p2;
    pipe_slot_cmp_p3       <= pipe_slot_cmp_p2;
    pipe_p1_reach_p3       <= pipe_p1_reach_p2;
    pipe_p1_taken_p3       <= pipe_p1_taken_p2;
    pipe_end_p3            <= pipe_end_p2;
    pipe_btb_dir_p3        <= pipe_btb_dir_p2;
    pipe_target0_p3        <= pipe_target0_p2;
    pipe_target1_p3        <= pipe_target1_p2;
    pipe_fall_p3           <= pipe_fall_p2;
    pipe_p1_next_p3        <= pipe_p1_next_p2;
    pipe_seq_p3            <= pipe_seq_p2;
    pipe_btb_hit_p3        <= pipe_btb_hit_p2;
    pipe_btb_way_p3        <= pipe_btb_way_p2;
    pipe_btb_valid_ways_p3 <= pipe_btb_valid_ways_p2;
    pipe_btb_entry_p3      <= pipe_btb_entry_p2;
    pipe_eq_p3             <= pipe_eq_p2;
    pipe_last_off_p3       <= pipe_last_off_p2;
    pipe_cross_p3          <= pipe_cross_p2;
  end

endmodule
