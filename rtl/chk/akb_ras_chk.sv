// =============================================================================
// akb_ras_chk.sv
// Bound checker for the return stacks
// =============================================================================

module akb_ras_chk #(
    parameter int RAS_DEPTH = 32
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [               1:0] pipe_valid_p1,
    input logic                      pipe_hart_p1,
    input logic [              93:0] pipe_pc_p1,
    input logic                      pipe_blank_p1,
    input logic [               3:0] pipe_slot_valid_p1,
    input logic [              15:0] pipe_slot_off_p1,
    input logic [              11:0] pipe_slot_type_p1,
    input logic [               3:0] pipe_slot_cmp_p1,
    input logic [               3:0] pipe_reach_p1,
    input logic [               3:0] pipe_taken_p1,
    input logic                      pipe_p1_disc_b,
    input logic [               1:0] pipe_valid_p2,
    input logic                      pipe_hart_p2,
    input logic [               1:0] pipe_valid_p3,
    input logic                      pipe_hart_p3,
    input logic                      pipe_p3_override,
    input logic [             683:0] pipe_blk_p3,
    input logic [               1:0] pipe_cmt_valid,
    input logic [               1:0] ftq_rd_valid_rd,
    input logic [               1:0] ftq_rd_all_rd,
    input logic [               1:0] ftq_rd_ckpt_valid_rd,
    input logic [               9:0] ftq_rd_ras_ptr_rd,
    input logic [              93:0] ftq_rd_ras_top_rd,
    input logic [               3:0] ftq_rd_ras_op_rd,
    input logic [              93:0] ftq_rd_ras_push_rd,
    input logic [              46:0] ras_top_p1,
    input logic [              46:0] ras_next_p1,
    input logic [               9:0] ras_ckpt_ptr_p3,
    input logic [              93:0] ras_ckpt_top_p3,
    input logic [               9:0] ras_ptr_q,
    input logic [2*RAS_DEPTH*47-1:0] ras_stack_q
);

  `include "akb_defs.vh"

  default clocking chk_cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int STACK_W = RAS_DEPTH * 47;
  localparam int CE_W = AKB_CE_W;

  function automatic logic [4:0] chk_up(input logic [4:0] ptr);
    return (ptr == 5'(RAS_DEPTH - 1)) ? 5'd0 : ptr + 5'd1;
  endfunction

  function automatic logic [4:0] chk_down(input logic [4:0] ptr);
    return (ptr == 5'd0) ? 5'(RAS_DEPTH - 1) : ptr - 5'd1;
  endfunction

  function automatic logic [1:0] chk_op(input logic live, input logic [2:0] slot_type);
    if (!live) return 2'd0;
    if ((slot_type == AKB_BR_CALL) || (slot_type == AKB_BR_ICALL)) return 2'd1;
    if (slot_type == AKB_BR_RET) return 2'd2;
    return 2'd0;
  endfunction

  // One operation on a stack: push writes above the pointer, pop only moves it
  function automatic logic [4:0] chk_step(input logic [4:0] ptr, input logic [1:0] op);
    return (op == 2'd1) ? chk_up(ptr) : (op == 2'd2) ? chk_down(ptr) : ptr;
  endfunction

  function automatic logic [STACK_W-1:0] chk_write(input logic [STACK_W-1:0] stack,
                                                   input logic [4:0] ptr, input logic [1:0] op,
                                                   input logic [46:0] link);
    logic [STACK_W-1:0] result;
    result = stack;
    if (op == 2'd1) result[chk_up(ptr)*47+:47] = link;
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Reference P1 and P3 operations
  // --------------------------------------------------------------------------

  logic [ 3:0] chk_p1_op;
  logic [93:0] chk_p1_link;
  logic [ 3:0] chk_p3_op;
  logic [93:0] chk_p3_link;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      logic [1:0] go;
      logic slot;
      logic [CE_W-1:0] blk;
      logic [AKB_CS_W-1:0] s0;
      logic [AKB_CS_W-1:0] s1;
      logic [AKB_CS_W-1:0] pick;

      go = pipe_slot_valid_p1[2*lane+:2] & pipe_reach_p1[2*lane+:2] & pipe_taken_p1[2*lane+:2];
      slot = !go[0];
      chk_p1_op[2*lane+:2] = chk_op(
        pipe_valid_p1[lane] && !pipe_blank_p1 && (go != 2'b00),
        pipe_slot_type_p1[(2*lane+slot)*3+:3]
      );
      chk_p1_link[lane*47+:47] = {pipe_pc_p1[lane*47+4+:43], pipe_slot_off_p1[(2*lane+slot)*4+:4]}
          + (pipe_slot_cmp_p1[2*lane+slot] ? 47'd1 : 47'd2);

      blk = pipe_blk_p3[lane*CE_W+:CE_W];
      s0 = blk[AKB_CE_SLOT_LSB+:AKB_CS_W];
      s1 = blk[AKB_CE_SLOT_LSB+AKB_CS_W+:AKB_CS_W];
      go = {s1[0] && s1[1] && s1[2], s0[0] && s0[1] && s0[2]};
      pick = go[0] ? s0 : s1;
      chk_p3_op[2*lane+:2] = chk_op(go != 2'b00, pick[AKB_CS_TYPE_LSB+:3]);
      chk_p3_link[lane*47+:47] = {blk[AKB_CE_PC_LSB+4+:43], pick[AKB_CS_OFF_LSB+:4]}
          + (pick[AKB_CS_CMP_BIT] ? 47'd1 : 47'd2);
    end
  end

  // B checkpoints the stack after A's P1 operation
  logic [4:0] chk_p2_ptr_q;
  logic [46:0] chk_p2_top_q;
  logic [4:0] chk_p1_ptr;
  logic [4:0] chk_ckpt_b_ptr;
  logic [STACK_W-1:0] chk_ckpt_b_stack;
  logic [46:0] chk_ckpt_b_top;

  always_comb begin
    chk_p1_ptr = ras_ptr_q[pipe_hart_p1*5+:5];
    chk_ckpt_b_ptr = chk_p1_ptr;
    chk_ckpt_b_stack = ras_stack_q[pipe_hart_p1*STACK_W+:STACK_W];
    chk_ckpt_b_stack =
        chk_write(chk_ckpt_b_stack, chk_ckpt_b_ptr, chk_p1_op[1:0], chk_p1_link[0+:47]);
    chk_ckpt_b_ptr = chk_step(chk_ckpt_b_ptr, chk_p1_op[1:0]);
    chk_ckpt_b_top = chk_ckpt_b_stack[chk_ckpt_b_ptr*47+:47];
  end

  always_ff @(posedge clk) begin
    chk_p2_ptr_q <= chk_p1_ptr;
    chk_p2_top_q <= ras_top_p1;
  end

  // --------------------------------------------------------------------------
  // Stack reads and checkpoints
  // --------------------------------------------------------------------------

  ap_top_p1 :
  assert property (ras_top_p1 === ras_stack_q[pipe_hart_p1*STACK_W+chk_p1_ptr*47+:47])
  else $error("ras_top_p1 is not the top of hart %0d", pipe_hart_p1);

  ap_next_p1 :
  assert property (ras_next_p1 === ras_stack_q[pipe_hart_p1*STACK_W+chk_down(chk_p1_ptr)*47+:47])
  else $error("ras_next_p1 is not the entry below the top of hart %0d", pipe_hart_p1);

  ap_ckpt_a :
  assert property (##2 (ras_ckpt_ptr_p3[4:0] == $past(
      chk_p1_ptr, 2
  )) && (ras_ckpt_top_p3[46:0] === $past(
      ras_top_p1, 2
  )))
  else $error("P3 checkpoint of A does not follow the P1 stack");

  ap_ckpt_b :
  assert property (##2 (ras_ckpt_ptr_p3[9:5] == $past(
      chk_ckpt_b_ptr, 2
  )) && (ras_ckpt_top_p3[93:47] === $past(
      chk_ckpt_b_top, 2
  )))
  else $error("P3 checkpoint of B is not the stack after A's P1 operation");

  // A lone first block after a redirect that finds its half full moves to the
  // park register and commits nothing, and the stack restores from its
  // checkpoint on lane 0. This unit sees no park signal, so a lone block may
  // override without a commit.
  ap_ckpt_blk :
  assert property (pipe_p3_override && !ftq_rd_valid_rd[pipe_hart_p3]
                   |-> (pipe_cmt_valid[0] || (pipe_valid_p3 == 2'b01))
                   && (pipe_blk_p3[pipe_cmt_valid[1]*CE_W+AKB_CE_RPTR_LSB+:5]
                       == ras_ckpt_ptr_p3[pipe_cmt_valid[1]*5+:5])
                   && (pipe_blk_p3[pipe_cmt_valid[1]*CE_W+AKB_CE_RTOP_LSB+:47]
                       === ras_ckpt_top_p3[pipe_cmt_valid[1]*47+:47]))
  else $error("checkpoint recorded in the overriding block differs from the stage checkpoint");

  // --------------------------------------------------------------------------
  // Per-hart reference
  // --------------------------------------------------------------------------

  for (genvar hart = 0; hart < 2; hart++) begin : g_hart

    logic [4:0] ptr;
    logic [STACK_W-1:0] stack;
    logic rd;
    logic p3;
    logic p1;
    logic [1:0] rd_op;
    logic [4:0] exp_ptr;
    logic [STACK_W-1:0] exp_stack;
    logic [4:0] exp_ptr_q;
    logic [STACK_W-1:0] exp_stack_q;
    logic exp_valid_q;

    assign ptr = ras_ptr_q[hart*5+:5];
    assign stack = ras_stack_q[hart*STACK_W+:STACK_W];
    assign rd = ftq_rd_valid_rd[hart];
    assign p3 = pipe_p3_override && (pipe_hart_p3 == hart);
    assign p1 = (pipe_hart_p1 == hart) && !rd && !p3;
    assign rd_op = ftq_rd_ras_op_rd[hart*2+:2];

    always_comb begin
      logic last;
      logic own_p3;
      logic own_p2;
      exp_ptr = ptr;
      exp_stack = stack;
      last = pipe_cmt_valid[1];
      own_p3 = pipe_valid_p3[0] && (pipe_hart_p3 == hart);
      own_p2 = pipe_valid_p2[0] && (pipe_hart_p2 == hart);
      if (rd) begin
        if (ftq_rd_ckpt_valid_rd[hart]) begin
          exp_ptr = ftq_rd_ras_ptr_rd[hart*5+:5];
          exp_stack[exp_ptr*47+:47] = ftq_rd_ras_top_rd[hart*47+:47];
        end else if (ftq_rd_all_rd[hart] && (own_p3 || own_p2)) begin
          exp_ptr = own_p3 ? ras_ckpt_ptr_p3[4:0] : chk_p2_ptr_q;
          exp_stack[exp_ptr*47+:47] = own_p3 ? ras_ckpt_top_p3[46:0] : chk_p2_top_q;
        end
        exp_stack = chk_write(exp_stack, exp_ptr, rd_op, ftq_rd_ras_push_rd[hart*47+:47]);
        exp_ptr   = chk_step(exp_ptr, rd_op);
      end else if (p3) begin
        exp_ptr = ras_ckpt_ptr_p3[last*5+:5];
        exp_stack[exp_ptr*47+:47] = ras_ckpt_top_p3[last*47+:47];
        exp_stack = chk_write(exp_stack, exp_ptr, chk_p3_op[last*2+:2], chk_p3_link[last*47+:47]);
        exp_ptr = chk_step(exp_ptr, chk_p3_op[last*2+:2]);
      end else if (p1) begin
        exp_stack = chk_write(exp_stack, exp_ptr, chk_p1_op[1:0], chk_p1_link[0+:47]);
        exp_ptr = chk_step(exp_ptr, chk_p1_op[1:0]);
        exp_stack = chk_write(exp_stack, exp_ptr, pipe_p1_disc_b ? 2'd0 : chk_p1_op[3:2],
                              chk_p1_link[47+:47]);
        exp_ptr = chk_step(exp_ptr, pipe_p1_disc_b ? 2'd0 : chk_p1_op[3:2]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        exp_valid_q <= 1'b0;
      end else begin
        exp_valid_q <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      exp_ptr_q   <= exp_ptr;
      exp_stack_q <= exp_stack;
    end

    ap_ptr_range :
    assert property (32'(ptr) < RAS_DEPTH)
    else $error("hart %0d pointer %0d past the stack", hart, ptr);

    ap_rd_op_code :
    assert property (rd |-> (rd_op != 2'd3))
    else $error("hart %0d redirect RAS operation code 3", hart);

    ap_rd_all_no_op :
    assert property (rd && ftq_rd_all_rd[hart] |-> (rd_op == 2'd0))
    else $error("hart %0d flush-all carries a RAS operation", hart);

    ap_ptr_next :
    assert property (exp_valid_q |-> (ptr == exp_ptr_q))
    else $error("hart %0d pointer %0d, expected %0d", hart, ptr, exp_ptr_q);

    ap_stack_next :
    assert property (exp_valid_q |-> (stack === exp_stack_q))
    else $error("hart %0d stack entries differ from the reference", hart);

    cp_p1_push :
    cover property (p1 && chk_p1_op[1:0] == 2'd1);

    cp_p1_pop :
    cover property (p1 && chk_p1_op[1:0] == 2'd2);

    cp_pair_push_push :
    cover property (p1 && chk_p1_op == 4'b0101 && !pipe_p1_disc_b);

    cp_pair_pop_push :
    cover property (p1 && chk_p1_op == 4'b0110 && !pipe_p1_disc_b);

    cp_pair_push_pop :
    cover property (p1 && chk_p1_op == 4'b1001 && !pipe_p1_disc_b);

    cp_pair_disc_b :
    cover property (p1 && chk_p1_op[3:2] != 2'd0 && pipe_p1_disc_b);

    cp_wrap :
    cover property (p1 && chk_p1_op[1:0] == 2'd1 && (ptr == 5'(RAS_DEPTH - 1)));

    cp_repair_push :
    cover property (rd && ftq_rd_ckpt_valid_rd[hart] && (rd_op == 2'd1));

    cp_repair_pop :
    cover property (rd && ftq_rd_ckpt_valid_rd[hart] && (rd_op == 2'd2));

    cp_flush_all_stage :
    cover property (rd && ftq_rd_all_rd[hart] && !ftq_rd_ckpt_valid_rd[hart]);

    cp_p3_restore_a :
    cover property (!rd && p3 && !pipe_cmt_valid[1]);

    cp_p3_restore_b :
    cover property (!rd && p3 && pipe_cmt_valid[1]);

  end

endmodule
