// =============================================================================
// akb_ras.v
// Per-hart return stacks with checkpoint restore
// =============================================================================

module akb_ras #(
    parameter integer RAS_DEPTH = 32
) (
    input wire clk,
    input wire rst_n,

    // P1 block
    input wire        pipe_valid_p1,
    input wire        pipe_hart_p1,
    // Offset bits come from the slot
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [46:0] pipe_pc_p1,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire        pipe_blank_p1,
    input wire [ 1:0] pipe_slot_valid_p1,
    input wire [ 7:0] pipe_slot_off_p1,
    input wire [ 5:0] pipe_slot_type_p1,
    input wire [ 1:0] pipe_slot_cmp_p1,
    input wire [ 1:0] pipe_reach_p1,
    input wire [ 1:0] pipe_taken_p1,

    // P2 and P3 blocks
    input wire         pipe_valid_p2,
    input wire         pipe_hart_p2,
    input wire         pipe_valid_p3,
    input wire         pipe_hart_p3,
    input wire         pipe_p3_override,
    // Only the block PC and the slot fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [335:0] pipe_blk_p3,
    /* verilator lint_on UNUSEDSIGNAL */

    // Redirect
    input wire [ 1:0] ftq_rd_valid_rd,
    input wire [ 1:0] ftq_rd_all_rd,
    input wire [ 1:0] ftq_rd_ckpt_valid_rd,
    input wire [ 9:0] ftq_rd_ras_ptr_rd,
    input wire [93:0] ftq_rd_ras_top_rd,
    input wire [ 3:0] ftq_rd_ras_op_rd,
    input wire [93:0] ftq_rd_ras_push_rd,

    // Outputs
    output wire [46:0] ras_top_p1,
    output reg  [ 4:0] ras_ckpt_ptr_p3,
    output reg  [46:0] ras_ckpt_top_p3
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "akb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam integer PC_W = AKB_PC_W;
  localparam integer PTR_W = AKB_RAS_PTR_W;
  localparam integer STACK_W = RAS_DEPTH * PC_W;
  localparam [PTR_W-1:0] PTR_LAST = RAS_DEPTH[PTR_W-1:0] - 1'b1;

  localparam [1:0] OP_NONE = 2'd0;
  localparam [1:0] OP_PUSH = 2'd1;
  localparam [1:0] OP_POP = 2'd2;

  // ==========================================================================
  // State
  // ==========================================================================

  reg [AKB_HARTS*PTR_W-1:0] ras_ptr_q;
  reg [AKB_HARTS*STACK_W-1:0] ras_stack_q;

  reg [PTR_W-1:0] ras_ckpt_ptr_p2;
  reg [PC_W-1:0] ras_ckpt_top_p2;

  // ==========================================================================
  // Stack reads
  // ==========================================================================

  wire [PTR_W-1:0] ras_ptr_h0 = ras_ptr_q[0+:PTR_W];
  wire [PTR_W-1:0] ras_ptr_h1 = ras_ptr_q[PTR_W+:PTR_W];
  wire [PC_W-1:0] ras_top_h0 = ras_stack_q[ras_ptr_h0*PC_W+:PC_W];
  wire [PC_W-1:0] ras_top_h1 = ras_stack_q[STACK_W+ras_ptr_h1*PC_W+:PC_W];

  wire [PTR_W-1:0] ras_ptr_p1 = pipe_hart_p1 ? ras_ptr_h1 : ras_ptr_h0;

  assign ras_top_p1 = pipe_hart_p1 ? ras_top_h1 : ras_top_h0;

  // ==========================================================================
  // P1 operation
  // ==========================================================================

  wire [1:0] ras_go_p1 = pipe_slot_valid_p1 & pipe_reach_p1 & pipe_taken_p1;
  wire ras_sel_p1 = ~ras_go_p1[0];
  wire [2:0] ras_type_p1 = ras_sel_p1 ? pipe_slot_type_p1[5:3] : pipe_slot_type_p1[2:0];
  wire [3:0] ras_off_p1 = ras_sel_p1 ? pipe_slot_off_p1[7:4] : pipe_slot_off_p1[3:0];
  wire ras_cmp_p1 = ras_sel_p1 ? pipe_slot_cmp_p1[1] : pipe_slot_cmp_p1[0];
  wire ras_live_p1 = pipe_valid_p1 & ~pipe_blank_p1 & (|ras_go_p1);

  wire [PC_W-1:0] ras_slot_pc_p1 = {pipe_pc_p1[PC_W-1:AKB_OFF_W], ras_off_p1};
  wire [PC_W-1:0] ras_link_p1 = ras_slot_pc_p1 + (ras_cmp_p1 ? 47'd1 : 47'd2);

  reg [1:0] ras_op_p1;
  always @(*) begin
    ras_op_p1 = OP_NONE;
    if (ras_live_p1) begin
      case (ras_type_p1)
        AKB_BR_CALL, AKB_BR_ICALL: ras_op_p1 = OP_PUSH;
        AKB_BR_RET:                ras_op_p1 = OP_POP;
        default:                   ras_op_p1 = OP_NONE;
      endcase
    end
  end

  // ==========================================================================
  // P3 final operation
  // ==========================================================================

  wire [AKB_CS_W-1:0] ras_s0_p3 = pipe_blk_p3[AKB_CE_SLOT_LSB+:AKB_CS_W];
  wire [AKB_CS_W-1:0] ras_s1_p3 = pipe_blk_p3[AKB_CE_SLOT_LSB+AKB_CS_W+:AKB_CS_W];
  wire [PC_W-1:AKB_OFF_W] ras_region_p3 = pipe_blk_p3[AKB_CE_PC_LSB+AKB_OFF_W+:PC_W-AKB_OFF_W];

  wire [1:0] ras_go_p3 = {
    ras_s1_p3[AKB_CS_VALID_BIT] & ras_s1_p3[AKB_CS_REACH_BIT] & ras_s1_p3[AKB_CS_TAKEN_BIT],
    ras_s0_p3[AKB_CS_VALID_BIT] & ras_s0_p3[AKB_CS_REACH_BIT] & ras_s0_p3[AKB_CS_TAKEN_BIT]
  };
  wire [AKB_CS_W-1:0] ras_slot_p3 = ras_go_p3[0] ? ras_s0_p3 : ras_s1_p3;
  wire [2:0] ras_type_p3 = ras_slot_p3[AKB_CS_TYPE_LSB+:3];
  wire [3:0] ras_off_p3 = ras_slot_p3[AKB_CS_OFF_LSB+:AKB_OFF_W];
  wire ras_cmp_p3 = ras_slot_p3[AKB_CS_CMP_BIT];

  wire [PC_W-1:0] ras_slot_pc_p3 = {ras_region_p3, ras_off_p3};
  wire [PC_W-1:0] ras_link_p3 = ras_slot_pc_p3 + (ras_cmp_p3 ? 47'd1 : 47'd2);

  reg [1:0] ras_op_p3;
  always @(*) begin
    ras_op_p3 = OP_NONE;
    if (|ras_go_p3) begin
      case (ras_type_p3)
        AKB_BR_CALL, AKB_BR_ICALL: ras_op_p3 = OP_PUSH;
        AKB_BR_RET:                ras_op_p3 = OP_POP;
        default:                   ras_op_p3 = OP_NONE;
      endcase
    end
  end

  // ==========================================================================
  // Checkpoint stages
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_ckpt_ptr_p2 <= {PTR_W{1'b0}};
      ras_ckpt_top_p2 <= {PC_W{1'b0}};
      ras_ckpt_ptr_p3 <= {PTR_W{1'b0}};
      ras_ckpt_top_p3 <= {PC_W{1'b0}};
    end else begin
      ras_ckpt_ptr_p2 <= ras_ptr_p1;
      ras_ckpt_top_p2 <= ras_top_p1;
      ras_ckpt_ptr_p3 <= ras_ckpt_ptr_p2;
      ras_ckpt_top_p3 <= ras_ckpt_top_p2;
    end
  end

  // ==========================================================================
  // Per-hart update
  // ==========================================================================

  genvar hart;
  genvar entry;
  generate
    for (hart = 0; hart < AKB_HARTS; hart = hart + 1) begin : g_hart

      wire [PTR_W-1:0] ras_ptr_cur = ras_ptr_q[hart*PTR_W+:PTR_W];

      // Source selection, repair first
      wire ras_rd_hit = ftq_rd_valid_rd[hart];
      wire ras_p3_hit = pipe_p3_override & (pipe_hart_p3 == hart);
      wire ras_p1_hit = (pipe_hart_p1 == hart) & (ras_op_p1 != OP_NONE);

      // Flush-all without an FTQ checkpoint takes the oldest block in P3 or P2.
      // A block in P1 checkpoints the current stack, so nothing is restored.
      wire ras_own_p3 = pipe_valid_p3 & (pipe_hart_p3 == hart);
      wire ras_own_p2 = pipe_valid_p2 & (pipe_hart_p2 == hart);
      wire ras_rd_stage = ftq_rd_all_rd[hart] & ~ftq_rd_ckpt_valid_rd[hart] & (ras_own_p3 | ras_own_p2);

      reg ras_restore;
      reg [PTR_W-1:0] ras_base_ptr;
      reg [PC_W-1:0] ras_base_top;
      reg [1:0] ras_op;
      reg [PC_W-1:0] ras_link;

      always @(*) begin
        ras_restore  = 1'b0;
        ras_base_ptr = ras_ptr_cur;
        ras_base_top = ras_ckpt_top_p3;
        ras_op       = OP_NONE;
        ras_link     = ras_link_p1;
        if (ras_rd_hit) begin
          ras_op   = ftq_rd_ras_op_rd[hart*2+:2];
          ras_link = ftq_rd_ras_push_rd[hart*PC_W+:PC_W];
          if (ftq_rd_ckpt_valid_rd[hart]) begin
            ras_restore  = 1'b1;
            ras_base_ptr = ftq_rd_ras_ptr_rd[hart*PTR_W+:PTR_W];
            ras_base_top = ftq_rd_ras_top_rd[hart*PC_W+:PC_W];
          end else if (ras_rd_stage) begin
            ras_restore  = 1'b1;
            ras_base_ptr = ras_own_p3 ? ras_ckpt_ptr_p3 : ras_ckpt_ptr_p2;
            ras_base_top = ras_own_p3 ? ras_ckpt_top_p3 : ras_ckpt_top_p2;
          end
        end else if (ras_p3_hit) begin
          ras_restore  = 1'b1;
          ras_base_ptr = ras_ckpt_ptr_p3;
          ras_base_top = ras_ckpt_top_p3;
          ras_op       = ras_op_p3;
          ras_link     = ras_link_p3;
        end else if (ras_p1_hit) begin
          ras_op = ras_op_p1;
        end
      end

      // Pointer arithmetic wraps at the stack depth
      wire [PTR_W-1:0] ras_ptr_up = (ras_base_ptr == PTR_LAST) ? {PTR_W{1'b0}} : ras_base_ptr + 1'b1;
      wire [PTR_W-1:0] ras_ptr_down = (ras_base_ptr == {PTR_W{1'b0}}) ? PTR_LAST : ras_base_ptr - 1'b1;
      wire ras_push = (ras_op == OP_PUSH);
      wire ras_pop = (ras_op == OP_POP);
      wire [PTR_W-1:0] ras_ptr_next = ras_push ? ras_ptr_up : (ras_pop ? ras_ptr_down : ras_base_ptr);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ras_ptr_q[hart*PTR_W+:PTR_W] <= {PTR_W{1'b0}};
        end else begin
          ras_ptr_q[hart*PTR_W+:PTR_W] <= ras_ptr_next;
        end
      end

      // The push lands one entry above the base, so the entry selects decode
      // the base pointer alone. An adder behind the late repair pointer
      // missed the clock.
      wire [RAS_DEPTH-1:0] ras_base_hot;

      for (entry = 0; entry < RAS_DEPTH; entry = entry + 1) begin : g_base_hot
        assign ras_base_hot[entry] = (ras_base_ptr == entry);
      end

      // Entries are storage and are not reset
      for (entry = 0; entry < RAS_DEPTH; entry = entry + 1) begin : g_entry
        localparam integer BELOW = (entry == 0) ? RAS_DEPTH - 1 : entry - 1;
        wire ras_push_here = ras_push & ras_base_hot[BELOW];
        wire ras_restore_here = ras_restore & ras_base_hot[entry];
        always @(posedge clk) begin
          if (ras_push_here) begin
            ras_stack_q[hart*STACK_W+entry*PC_W+:PC_W] <= ras_link;
          end else if (ras_restore_here) begin
            ras_stack_q[hart*STACK_W+entry*PC_W+:PC_W] <= ras_base_top;
          end
        end
      end

    end
  endgenerate

endmodule
