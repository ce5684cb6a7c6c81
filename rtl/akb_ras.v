// =============================================================================
// akb_ras.v
// Per-hart return stacks with checkpoint restore
// =============================================================================

module akb_ras #(
    parameter integer RAS_DEPTH = 32
) (
    input wire clk,
    input wire rst_n,

    // P1 pair
    input wire [ 1:0] pipe_valid_p1,
    input wire        pipe_hart_p1,
    // Offset bits come from the slot
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [93:0] pipe_pc_p1,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire        pipe_blank_p1,
    input wire [ 3:0] pipe_slot_valid_p1,
    input wire [15:0] pipe_slot_off_p1,
    input wire [11:0] pipe_slot_type_p1,
    input wire [ 3:0] pipe_slot_cmp_p1,
    input wire [ 3:0] pipe_reach_p1,
    input wire [ 3:0] pipe_taken_p1,
    input wire        pipe_p1_disc_b,

    // P2 and P3 pairs. A pair holds A whenever it holds B, only the block
    // PCs and slot fields of a block are read, and lane 1 of the commit bus
    // names the last committed lane.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [  1:0] pipe_valid_p2,
    input wire         pipe_hart_p2,
    input wire [  1:0] pipe_valid_p3,
    input wire         pipe_hart_p3,
    input wire         pipe_p3_override,
    input wire [683:0] pipe_blk_p3,
    input wire [  1:0] pipe_cmt_valid,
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
    output wire [46:0] ras_next_p1,
    output reg  [ 9:0] ras_ckpt_ptr_p3,
    output reg  [93:0] ras_ckpt_top_p3
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "akb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam integer LANES = AKB_LANES;
  localparam integer PC_W = AKB_PC_W;
  localparam integer CE_W = AKB_CE_W;
  localparam integer PTR_W = AKB_RAS_PTR_W;
  localparam integer STACK_W = RAS_DEPTH * PC_W;
  localparam [PTR_W-1:0] PTR_LAST = RAS_DEPTH[PTR_W-1:0] - 1'b1;

  localparam [1:0] OP_NONE = 2'd0;
  localparam [1:0] OP_PUSH = 2'd1;
  localparam [1:0] OP_POP = 2'd2;

  // Pointer steps, wrapping at the stack depth
  function [PTR_W-1:0] ptr_up;
    input [PTR_W-1:0] ptr;
    ptr_up = (ptr == PTR_LAST) ? {PTR_W{1'b0}} : ptr + 1'b1;
  endfunction

  function [PTR_W-1:0] ptr_down;
    input [PTR_W-1:0] ptr;
    ptr_down = (ptr == {PTR_W{1'b0}}) ? PTR_LAST : ptr - 1'b1;
  endfunction

  // Operation of a taken slot
  function [1:0] slot_op;
    input [2:0] slot_type;
    begin
      case (slot_type)
        AKB_BR_CALL, AKB_BR_ICALL: slot_op = OP_PUSH;
        AKB_BR_RET:                slot_op = OP_POP;
        default:                   slot_op = OP_NONE;
      endcase
    end
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================

  reg [AKB_HARTS*PTR_W-1:0] ras_ptr_q;
  reg [AKB_HARTS*STACK_W-1:0] ras_stack_q;

  reg [LANES*PTR_W-1:0] ras_ckpt_ptr_p2;
  reg [LANES*PC_W-1:0] ras_ckpt_top_p2;

  // ==========================================================================
  // Stack reads
  // ==========================================================================

  wire [PTR_W-1:0] ras_ptr_h0 = ras_ptr_q[0+:PTR_W];
  wire [PTR_W-1:0] ras_ptr_h1 = ras_ptr_q[PTR_W+:PTR_W];
  wire [PTR_W-1:0] ras_below_h0 = ptr_down(ras_ptr_h0);
  wire [PTR_W-1:0] ras_below_h1 = ptr_down(ras_ptr_h1);
  wire [PC_W-1:0] ras_top_h0 = ras_stack_q[ras_ptr_h0*PC_W+:PC_W];
  wire [PC_W-1:0] ras_top_h1 = ras_stack_q[STACK_W+ras_ptr_h1*PC_W+:PC_W];
  wire [PC_W-1:0] ras_next_h0 = ras_stack_q[ras_below_h0*PC_W+:PC_W];
  wire [PC_W-1:0] ras_next_h1 = ras_stack_q[STACK_W+ras_below_h1*PC_W+:PC_W];

  wire [PTR_W-1:0] ras_ptr_p1 = pipe_hart_p1 ? ras_ptr_h1 : ras_ptr_h0;

  assign ras_top_p1  = pipe_hart_p1 ? ras_top_h1 : ras_top_h0;
  assign ras_next_p1 = pipe_hart_p1 ? ras_next_h1 : ras_next_h0;

  // ==========================================================================
  // P1 operations, A then B
  // ==========================================================================

  wire [LANES*2-1:0] ras_op_p1;
  wire [LANES*PC_W-1:0] ras_link_p1;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_p1_lane
      wire [1:0] go = pipe_slot_valid_p1[2*lane+:2] & pipe_reach_p1[2*lane+:2]
                    & pipe_taken_p1[2*lane+:2];
      wire slot = ~go[0];
      wire [2:0] slot_type = pipe_slot_type_p1[(2*lane+slot)*3+:3];
      wire [AKB_OFF_W-1:0] off = pipe_slot_off_p1[(2*lane+slot)*AKB_OFF_W+:AKB_OFF_W];
      wire cmp = pipe_slot_cmp_p1[2*lane+slot];
      wire live = pipe_valid_p1[lane] & ~pipe_blank_p1 & (|go);

      // The region and its successor come from the stage register, and the
      // late slot offset only picks one by the carry of the low add
      wire [PC_W-AKB_OFF_W-1:0] region = pipe_pc_p1[lane*PC_W+AKB_OFF_W+:PC_W-AKB_OFF_W];
      (* keep *)
      wire [PC_W-AKB_OFF_W-1:0] region_up = region + 1'b1;
      wire [AKB_OFF_W:0] low = {1'b0, off} + (cmp ? 5'd1 : 5'd2);

      assign ras_op_p1[2*lane+:2] = live ? slot_op(slot_type) : OP_NONE;
      assign ras_link_p1[lane*PC_W+:PC_W] = {
        low[AKB_OFF_W] ? region_up : region, low[AKB_OFF_W-1:0]
      };
    end
  endgenerate

  // B's operation is taken as if B survives. The discard of B comes from the
  // compare of A's P1 next PC, late in the cycle, so it only picks between
  // finished pointers and gates the select of B's entry.
  wire [1:0] ras_op_a_p1 = ras_op_p1[1:0];
  wire [1:0] ras_op_b_p1 = ras_op_p1[3:2];
  wire [PC_W-1:0] ras_link_a_p1 = ras_link_p1[0+:PC_W];
  wire [PC_W-1:0] ras_link_b_p1 = ras_link_p1[PC_W+:PC_W];

  // B checkpoints the stack as A's P1 operation leaves it, which is also the
  // top that akb_pipe forms for B from ras_top_p1 and ras_next_p1
  wire [PTR_W-1:0] ras_ckpt_ptr_b_p1 = (ras_op_a_p1 == OP_PUSH) ? ptr_up(
      ras_ptr_p1
  ) : (ras_op_a_p1 == OP_POP) ? ptr_down(
      ras_ptr_p1
  ) : ras_ptr_p1;
  wire [PC_W-1:0] ras_ckpt_top_b_p1 = (ras_op_a_p1 == OP_PUSH) ? ras_link_a_p1
                                    : (ras_op_a_p1 == OP_POP) ? ras_next_p1
                                    : ras_top_p1;

  // ==========================================================================
  // P3 final operations
  // ==========================================================================

  wire [LANES*2-1:0] ras_op_p3;
  wire [LANES*PC_W-1:0] ras_link_p3;

  // The taken bits of the slots arrive late, so each slot forms its own
  // operation and return address, and the taken bits only pick between them
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_p3_lane
      localparam integer BASE = lane * CE_W;
      wire [AKB_CS_W-1:0] s0 = pipe_blk_p3[BASE+AKB_CE_SLOT_LSB+:AKB_CS_W];
      wire [AKB_CS_W-1:0] s1 = pipe_blk_p3[BASE+AKB_CE_SLOT_LSB+AKB_CS_W+:AKB_CS_W];
      wire [1:0] go = {
        s1[AKB_CS_VALID_BIT] & s1[AKB_CS_REACH_BIT] & s1[AKB_CS_TAKEN_BIT],
        s0[AKB_CS_VALID_BIT] & s0[AKB_CS_REACH_BIT] & s0[AKB_CS_TAKEN_BIT]
      };

      wire [PC_W-AKB_OFF_W-1:0] region = pipe_blk_p3[BASE+AKB_CE_PC_LSB+AKB_OFF_W+:PC_W-AKB_OFF_W];
      (* keep *)
      wire [PC_W-AKB_OFF_W-1:0] region_up = region + 1'b1;
      wire [AKB_OFF_W:0] low0 = {1'b0, s0[AKB_CS_OFF_LSB+:AKB_OFF_W]}
                              + (s0[AKB_CS_CMP_BIT] ? 5'd1 : 5'd2);
      wire [AKB_OFF_W:0] low1 = {1'b0, s1[AKB_CS_OFF_LSB+:AKB_OFF_W]}
                              + (s1[AKB_CS_CMP_BIT] ? 5'd1 : 5'd2);
      wire [PC_W-1:0] link0 = {low0[AKB_OFF_W] ? region_up : region, low0[AKB_OFF_W-1:0]};
      wire [PC_W-1:0] link1 = {low1[AKB_OFF_W] ? region_up : region, low1[AKB_OFF_W-1:0]};
      wire [1:0] op0 = slot_op(s0[AKB_CS_TYPE_LSB+:3]);
      wire [1:0] op1 = slot_op(s1[AKB_CS_TYPE_LSB+:3]);

      assign ras_op_p3[2*lane+:2] = go[0] ? op0 : go[1] ? op1 : OP_NONE;
      assign ras_link_p3[lane*PC_W+:PC_W] = go[0] ? link0 : link1;
    end
  endgenerate

  // The last committed lane restores its checkpoint
  wire ras_lane_p3 = pipe_cmt_valid[1];
  wire [1:0] ras_op_last_p3 = ras_lane_p3 ? ras_op_p3[3:2] : ras_op_p3[1:0];
  wire [PC_W-1:0] ras_link_last_p3 = ras_lane_p3 ? ras_link_p3[PC_W+:PC_W] : ras_link_p3[0+:PC_W];
  wire [PTR_W-1:0] ras_ptr_last_p3 = ras_lane_p3 ? ras_ckpt_ptr_p3[PTR_W+:PTR_W]
                                                 : ras_ckpt_ptr_p3[0+:PTR_W];
  wire [PC_W-1:0] ras_top_last_p3 = ras_lane_p3 ? ras_ckpt_top_p3[PC_W+:PC_W]
                                                : ras_ckpt_top_p3[0+:PC_W];

  // ==========================================================================
  // Checkpoint stages
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_ckpt_ptr_p2 <= {LANES * PTR_W{1'b0}};
      ras_ckpt_top_p2 <= {LANES * PC_W{1'b0}};
      ras_ckpt_ptr_p3 <= {LANES * PTR_W{1'b0}};
      ras_ckpt_top_p3 <= {LANES * PC_W{1'b0}};
    end else begin
      ras_ckpt_ptr_p2 <= {ras_ckpt_ptr_b_p1, ras_ptr_p1};
      ras_ckpt_top_p2 <= {ras_ckpt_top_b_p1, ras_top_p1};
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
      wire ras_p3_only = ras_p3_hit & ~ras_rd_hit;

      wire ras_p1_hit = (pipe_hart_p1 == hart) & ~ras_rd_hit;

      // Flush-all without an FTQ checkpoint takes A of the oldest pair in P3
      // or P2. A pair in P1 checkpoints the current stack, so nothing is
      // restored.
      wire ras_own_p3 = pipe_valid_p3[0] & (pipe_hart_p3 == hart);
      wire ras_own_p2 = pipe_valid_p2[0] & (pipe_hart_p2 == hart);
      wire ras_rd_stage = ftq_rd_all_rd[hart] & ~ftq_rd_ckpt_valid_rd[hart] & (ras_own_p3 | ras_own_p2);
      wire [PTR_W-1:0] ras_stage_ptr = ras_own_p3 ? ras_ckpt_ptr_p3[0+:PTR_W] : ras_ckpt_ptr_p2[0+:PTR_W];

      // Redirect restore and its one operation
      reg ras_restore;
      reg [PTR_W-1:0] ras_base_ptr;
      reg [PC_W-1:0] ras_base_top;
      reg [1:0] ras_op;
      reg [PC_W-1:0] ras_link;

      always @(*) begin
        ras_restore  = 1'b0;
        ras_base_ptr = ras_ptr_cur;
        ras_base_top = ftq_rd_ras_top_rd[hart*PC_W+:PC_W];
        ras_op       = OP_NONE;
        ras_link     = ftq_rd_ras_push_rd[hart*PC_W+:PC_W];
        if (ras_rd_hit) begin
          ras_op   = ftq_rd_ras_op_rd[hart*2+:2];
          ras_link = ftq_rd_ras_push_rd[hart*PC_W+:PC_W];
          if (ftq_rd_ckpt_valid_rd[hart]) begin
            ras_restore  = 1'b1;
            ras_base_ptr = ftq_rd_ras_ptr_rd[hart*PTR_W+:PTR_W];
            ras_base_top = ftq_rd_ras_top_rd[hart*PC_W+:PC_W];
          end else if (ras_rd_stage) begin
            ras_restore  = 1'b1;
            ras_base_ptr = ras_stage_ptr;
            ras_base_top = ras_own_p3 ? ras_ckpt_top_p3[0+:PC_W] : ras_ckpt_top_p2[0+:PC_W];
          end
        end
      end

      wire ras_push = (ras_op == OP_PUSH);
      wire ras_pop = (ras_op == OP_POP);
      wire [PTR_W-1:0] ras_ptr_rd = ras_push ? ptr_up(
          ras_base_ptr
      ) : ras_pop ? ptr_down(
          ras_base_ptr
      ) : ras_base_ptr;

      wire ras_push_p3 = (ras_op_last_p3 == OP_PUSH);
      wire ras_pop_p3 = (ras_op_last_p3 == OP_POP);
      wire [PTR_W-1:0] ras_ptr_p3 = ras_push_p3 ? ptr_up(
          ras_ptr_last_p3
      ) : ras_pop_p3 ? ptr_down(
          ras_ptr_last_p3
      ) : ras_ptr_last_p3;

      wire [PTR_W-1:0] ras_ptr_one = ras_p3_only ? ras_ptr_p3 : ras_ptr_rd;

      // P1 pair on the current pointer. A push of A lands above the current
      // top and a push of B above A's result, so both entry selects decode
      // the current pointer, which comes straight from the flops.
      wire ras_a_push = ras_p1_hit & (ras_op_a_p1 == OP_PUSH);
      wire ras_a_pop = ras_p1_hit & (ras_op_a_p1 == OP_POP);
      wire ras_a_none = ~ras_a_push & ~ras_a_pop;
      wire ras_b_push = ras_p1_hit & (ras_op_b_p1 == OP_PUSH);
      wire ras_b_pop = ras_p1_hit & (ras_op_b_p1 == OP_POP);
      wire [PTR_W-1:0] ras_ptr_up1 = ptr_up(ras_ptr_cur);
      wire [PTR_W-1:0] ras_ptr_up2 = ptr_up(ras_ptr_up1);
      wire [PTR_W-1:0] ras_ptr_down1 = ptr_down(ras_ptr_cur);
      wire [PTR_W-1:0] ras_ptr_down2 = ptr_down(ras_ptr_down1);
      wire [PTR_W-1:0] ras_ptr_a = ras_a_push ? ras_ptr_up1 : ras_a_pop ? ras_ptr_down1 : ras_ptr_cur;
      wire [PTR_W-1:0] ras_ptr_pair = ras_a_push ? (ras_b_push ? ras_ptr_up2
                                                 : ras_b_pop ? ras_ptr_cur : ras_ptr_up1)
                                    : ras_a_pop ? (ras_b_push ? ras_ptr_cur
                                                 : ras_b_pop ? ras_ptr_down2 : ras_ptr_down1)
                                    : (ras_b_push ? ras_ptr_up1
                                                 : ras_b_pop ? ras_ptr_down1 : ras_ptr_cur);

      wire [PTR_W-1:0] ras_ptr_keep = (ras_rd_hit | ras_p3_hit) ? ras_ptr_one : ras_ptr_pair;
      wire [PTR_W-1:0] ras_ptr_drop = (ras_rd_hit | ras_p3_hit) ? ras_ptr_one : ras_ptr_a;
      wire [PTR_W-1:0] ras_ptr_next = pipe_p1_disc_b ? ras_ptr_drop : ras_ptr_keep;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ras_ptr_q[hart*PTR_W+:PTR_W] <= {PTR_W{1'b0}};
        end else begin
          ras_ptr_q[hart*PTR_W+:PTR_W] <= ras_ptr_next;
        end
      end

      // The restore push lands one entry above the base, so its entry selects
      // decode the base pointer alone. An adder behind the late repair
      // pointer missed the clock. Each candidate base is decoded on its own,
      // so that the late checkpoint valid of a repair picks among decoded
      // pointers instead of feeding the decoder.
      wire [RAS_DEPTH-1:0] ras_rd_hot;
      wire [RAS_DEPTH-1:0] ras_stage_hot;
      wire [RAS_DEPTH-1:0] ras_lane0_hot;
      wire [RAS_DEPTH-1:0] ras_lane1_hot;
      wire [RAS_DEPTH-1:0] ras_cur_hot;

      for (entry = 0; entry < RAS_DEPTH; entry = entry + 1) begin : g_hot
        assign ras_rd_hot[entry]    = (ftq_rd_ras_ptr_rd[hart*PTR_W+:PTR_W] == entry);
        assign ras_stage_hot[entry] = (ras_stage_ptr == entry);
        assign ras_lane0_hot[entry] = (ras_ckpt_ptr_p3[0+:PTR_W] == entry);
        assign ras_lane1_hot[entry] = (ras_ckpt_ptr_p3[PTR_W+:PTR_W] == entry);
        assign ras_cur_hot[entry]   = (ras_ptr_cur == entry);
      end

      wire [RAS_DEPTH-1:0] ras_base_hot = ~ras_rd_hit ? ras_cur_hot
                                        : ftq_rd_ckpt_valid_rd[hart] ? ras_rd_hot
                                        : ras_rd_stage ? ras_stage_hot : ras_cur_hot;

      // P3 restore of each lane, picked by the late lane of the commit
      wire ras_push_l0_p3 = (ras_op_p3[1:0] == OP_PUSH);
      wire ras_push_l1_p3 = (ras_op_p3[3:2] == OP_PUSH);

      // B survives only without an override and without the P1 discard
      wire ras_b_live = ras_b_push & ~ras_p3_hit;

      // Entries are storage and are not reset. Each entry forms its next
      // value without the late outcomes first, and the override and then
      // the discard of B pick at the last two levels. A discarded B leaves
      // its entry as it was, so the discard only gates B's own select.
      for (entry = 0; entry < RAS_DEPTH; entry = entry + 1) begin : g_entry
        localparam integer BELOW = (entry + RAS_DEPTH - 1) % RAS_DEPTH;
        localparam integer BELOW2 = (entry + RAS_DEPTH - 2) % RAS_DEPTH;
        wire push_here = ras_push & ras_base_hot[BELOW];
        wire restore_here = ras_restore & ras_base_hot[entry];
        wire a_here = ras_a_push & ras_cur_hot[BELOW];
        wire b_slot = (ras_a_push & ras_cur_hot[BELOW2])
                    | (ras_a_pop & ras_cur_hot[entry])
                    | (ras_a_none & ras_cur_hot[BELOW]);
        wire b_here = ras_b_live & b_slot & ~pipe_p1_disc_b;
        wire p3_push_here = ras_lane_p3 ? (ras_push_l1_p3 & ras_lane1_hot[BELOW])
                                        : (ras_push_l0_p3 & ras_lane0_hot[BELOW]);
        wire p3_top_here = ras_lane_p3 ? ras_lane1_hot[entry] : ras_lane0_hot[entry];
        wire [PC_W-1:0] cur = ras_stack_q[hart*STACK_W+entry*PC_W+:PC_W];
        wire [PC_W-1:0] without_b = push_here ? ras_link : restore_here ? ras_base_top
                                  : a_here ? ras_link_a_p1 : cur;
        wire [PC_W-1:0] from_p3 = p3_push_here ? ras_link_last_p3
                                : p3_top_here ? ras_top_last_p3 : cur;
        wire [PC_W-1:0] early = ras_p3_only ? from_p3 : without_b;
        always @(posedge clk) begin
          ras_stack_q[hart*STACK_W+entry*PC_W+:PC_W] <= b_here ? ras_link_b_p1 : early;
        end
      end

    end
  endgenerate

endmodule
