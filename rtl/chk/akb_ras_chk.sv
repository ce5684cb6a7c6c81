// =============================================================================
// akb_ras_chk.sv
// Bound checker for the return stacks
// =============================================================================

module akb_ras_chk #(
    parameter int RAS_DEPTH = 32
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      pipe_valid_p1,
    input logic                      pipe_hart_p1,
    input logic [              46:0] pipe_pc_p1,
    input logic                      pipe_blank_p1,
    input logic [               1:0] pipe_slot_valid_p1,
    input logic [               7:0] pipe_slot_off_p1,
    input logic [               5:0] pipe_slot_type_p1,
    input logic [               1:0] pipe_slot_cmp_p1,
    input logic [               1:0] pipe_reach_p1,
    input logic [               1:0] pipe_taken_p1,
    input logic                      pipe_p3_override,
    input logic                      pipe_hart_p3,
    input logic [             335:0] pipe_blk_p3,
    input logic [               1:0] ftq_rd_valid_rd,
    input logic [               1:0] ftq_rd_all_rd,
    input logic [               1:0] ftq_rd_ckpt_valid_rd,
    input logic [               9:0] ftq_rd_ras_ptr_rd,
    input logic [              93:0] ftq_rd_ras_top_rd,
    input logic [               3:0] ftq_rd_ras_op_rd,
    input logic [              93:0] ftq_rd_ras_push_rd,
    input logic [              46:0] ras_top_p1,
    input logic [               4:0] ras_ckpt_ptr_p3,
    input logic [              46:0] ras_ckpt_top_p3,
    input logic [               9:0] ras_ptr_q,
    input logic [2*RAS_DEPTH*47-1:0] ras_stack_q
);

  `include "akb_defs.vh"

  default clocking chk_cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int STACK_W = RAS_DEPTH * 47;

  // --------------------------------------------------------------------------
  // Reference P1 operation
  // --------------------------------------------------------------------------

  logic [ 1:0] chk_go;
  logic        chk_slot;
  logic [ 2:0] chk_type;
  logic        chk_p1_push;
  logic        chk_p1_pop;
  logic [46:0] chk_link;

  always_comb begin
    chk_go = pipe_slot_valid_p1 & pipe_reach_p1 & pipe_taken_p1;
    chk_slot = !chk_go[0];
    chk_type = pipe_slot_type_p1[chk_slot*3+:3];
    chk_p1_push = pipe_valid_p1 && !pipe_blank_p1 && (chk_go != 2'b00)
        && ((chk_type == AKB_BR_CALL) || (chk_type == AKB_BR_ICALL));
    chk_p1_pop = pipe_valid_p1 && !pipe_blank_p1 && (chk_go != 2'b00) && (chk_type == AKB_BR_RET);
    chk_link = {pipe_pc_p1[46:4], pipe_slot_off_p1[chk_slot*4+:4]}
        + (pipe_slot_cmp_p1[chk_slot] ? 47'd1 : 47'd2);
  end

  function automatic logic [4:0] chk_up(input logic [4:0] ptr);
    return (ptr == 5'(RAS_DEPTH - 1)) ? 5'd0 : ptr + 5'd1;
  endfunction

  function automatic logic [4:0] chk_down(input logic [4:0] ptr);
    return (ptr == 5'd0) ? 5'(RAS_DEPTH - 1) : ptr - 5'd1;
  endfunction

  // --------------------------------------------------------------------------
  // Checkpoint stages
  // --------------------------------------------------------------------------

  logic [4:0] chk_p1_ptr;
  assign chk_p1_ptr = ras_ptr_q[pipe_hart_p1*5+:5];

  ap_top_p1 :
  assert property (ras_top_p1 == ras_stack_q[pipe_hart_p1*STACK_W+chk_p1_ptr*47+:47])
  else $error("ras_top_p1 is not the top of hart %0d", pipe_hart_p1);

  ap_ckpt_p3 :
  assert property (##2 (ras_ckpt_ptr_p3 == $past(
      chk_p1_ptr, 2
  )) && (ras_ckpt_top_p3 == $past(
      ras_top_p1, 2
  )))
  else $error("P3 checkpoint does not follow the P1 checkpoint");

  ap_ckpt_blk :
  assert property (pipe_p3_override |->
                   (pipe_blk_p3[AKB_CE_RPTR_LSB+:5] == ras_ckpt_ptr_p3)
                   && (pipe_blk_p3[AKB_CE_RTOP_LSB+:47] == ras_ckpt_top_p3))
  else $error("P3 block checkpoint differs from the stage checkpoint");

  // --------------------------------------------------------------------------
  // Per-hart rules
  // --------------------------------------------------------------------------

  for (genvar hart = 0; hart < 2; hart++) begin : g_hart

    logic [4:0] ptr;
    logic [STACK_W-1:0] stack;
    logic rd;
    logic p3;
    logic p1_push;
    logic p1_pop;
    logic [1:0] rd_op;
    logic [4:0] rd_ptr;

    assign ptr = ras_ptr_q[hart*5+:5];
    assign stack = ras_stack_q[hart*STACK_W+:STACK_W];
    assign rd = ftq_rd_valid_rd[hart];
    assign p3 = pipe_p3_override && (pipe_hart_p3 == hart);
    assign p1_push = chk_p1_push && (pipe_hart_p1 == hart);
    assign p1_pop = chk_p1_pop && (pipe_hart_p1 == hart);
    assign rd_op = ftq_rd_ras_op_rd[hart*2+:2];
    assign rd_ptr = ftq_rd_ras_ptr_rd[hart*5+:5];

    // Expected state after this cycle, checked in the next one
    logic               exp_ptr_valid_q;
    logic [        4:0] exp_ptr_q;
    logic               exp_top_valid_q;
    logic [        4:0] exp_top_idx_q;
    logic [       46:0] exp_top_q;
    logic               exp_push_valid_q;
    logic [       46:0] exp_push_q;
    logic               exp_hold_q;
    logic [        4:0] prev_ptr_q;
    logic [STACK_W-1:0] prev_stack_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        exp_ptr_valid_q  <= 1'b0;
        exp_top_valid_q  <= 1'b0;
        exp_push_valid_q <= 1'b0;
        exp_hold_q       <= 1'b0;
      end else begin
        exp_ptr_valid_q  <= 1'b0;
        exp_top_valid_q  <= 1'b0;
        exp_push_valid_q <= 1'b0;
        exp_hold_q       <= 1'b0;
        if (rd && ftq_rd_ckpt_valid_rd[hart]) begin
          exp_ptr_valid_q <= 1'b1;
          exp_ptr_q <= (rd_op == 2'd1) ? chk_up(
              rd_ptr
          ) : (rd_op == 2'd2) ? chk_down(
              rd_ptr
          ) : rd_ptr;
          exp_top_valid_q <= 1'b1;
          exp_top_idx_q <= rd_ptr;
          exp_top_q <= ftq_rd_ras_top_rd[hart*47+:47];
          exp_push_valid_q <= (rd_op == 2'd1);
          exp_push_q <= ftq_rd_ras_push_rd[hart*47+:47];
        end else if (!rd && p3) begin
          exp_top_valid_q <= 1'b1;
          exp_top_idx_q <= ras_ckpt_ptr_p3;
          exp_top_q <= ras_ckpt_top_p3;
        end else if (!rd && p1_push) begin
          exp_ptr_valid_q <= 1'b1;
          exp_ptr_q <= chk_up(ptr);
          exp_push_valid_q <= 1'b1;
          exp_push_q <= chk_link;
        end else if (!rd && p1_pop) begin
          exp_ptr_valid_q <= 1'b1;
          exp_ptr_q <= chk_down(ptr);
        end else if (!rd) begin
          exp_hold_q <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      prev_ptr_q   <= ptr;
      prev_stack_q <= stack;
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
    assert property (exp_ptr_valid_q |-> (ptr == exp_ptr_q))
    else $error("hart %0d pointer %0d, expected %0d", hart, ptr, exp_ptr_q);

    ap_restore :
    assert property (exp_top_valid_q |-> (stack[exp_top_idx_q*47+:47] == exp_top_q))
    else $error("hart %0d checkpoint entry %0d not restored", hart, exp_top_idx_q);

    ap_push :
    assert property (exp_push_valid_q |-> (stack[ptr*47+:47] == exp_push_q))
    else $error("hart %0d pushed address %h, expected %h", hart, stack[ptr*47+:47], exp_push_q);

    ap_pop_keeps :
    assert property (exp_ptr_valid_q && !exp_top_valid_q && !exp_push_valid_q
                     |-> (stack == prev_stack_q))
    else $error("hart %0d pop changed an entry", hart);

    ap_idle :
    assert property (exp_hold_q |-> (ptr == prev_ptr_q) && (stack == prev_stack_q))
    else $error("hart %0d stack changed without an operation", hart);

    cp_p1_push :
    cover property (!rd && !p3 && p1_push);

    cp_p1_pop :
    cover property (!rd && !p3 && p1_pop);

    cp_wrap :
    cover property (!rd && !p3 && p1_push && (ptr == 5'(RAS_DEPTH - 1)));

    cp_repair_push :
    cover property (rd && ftq_rd_ckpt_valid_rd[hart] && (rd_op == 2'd1));

    cp_repair_pop :
    cover property (rd && ftq_rd_ckpt_valid_rd[hart] && (rd_op == 2'd2));

    cp_flush_all_stage :
    cover property (rd && ftq_rd_all_rd[hart] && !ftq_rd_ckpt_valid_rd[hart]);

    cp_p3_restore :
    cover property (!rd && p3);

  end

endmodule
