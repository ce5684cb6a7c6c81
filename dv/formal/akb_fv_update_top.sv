// =============================================================================
// akb_fv_update_top.sv
// Update function against the specification and stack order
// =============================================================================

module akb_fv_update_top #(
    parameter int RS_DEPTH = 4
) (
    input logic                         clk,
    input logic [16+32+RS_DEPTH*22-1:0] hist_in,
    input logic [                  3:0] slot_reach,
    input logic [                  3:0] slot_cond,
    input logic [                  3:0] slot_taken,
    input logic [                  3:0] slot_nb,
    input logic [                 47:0] slot_tag,
    input logic [                  7:0] slot_path
);

  `include "akb_defs.vh"
  `include "akb_hash.vh"
  localparam int RAS_DEPTH = 4;
  `include "akb_fv_model.svh"
  `include "akb_fv_rs.svh"

  logic [HST_W-1:0] hist_out;
  logic [HST_W-1:0] expect_out;

  akb_hist_update #(
      .RS_DEPTH(RS_DEPTH),
      .SLOTS   (4)
  ) u_update (
      .hist_in        (hist_in),
      .hist_slot_reach(slot_reach),
      .hist_slot_cond (slot_cond),
      .hist_slot_taken(slot_taken),
      .hist_slot_nb   (slot_nb),
      .hist_slot_tag  (slot_tag),
      .hist_slot_path (slot_path),
      .hist_out       (hist_out)
  );

  // Reached slots in the order A slot 0, A slot 1, B slot 0, B slot 1
  always_comb begin
    expect_out = hist_in;
    for (int slot = 0; slot < 4; slot++)
      if (slot_reach[slot])
        expect_out = hist_step(expect_out, slot_cond[slot], slot_taken[slot], slot_nb[slot],
                               slot_tag[slot*12+:12], slot_path[slot*2+:2]);
  end

  // Any stack in recency order stays in order
  always @(posedge clk) begin
    asm_in_prefix : assume (rs_prefix(hist_in));
    asm_in_unique : assume (rs_unique(hist_in));
    asm_in_order : assume (rs_order(hist_in));
    ast_out_prefix : assert property (rs_prefix(hist_out));
    ast_out_unique : assert property (rs_unique(hist_out));
    ast_out_order : assert property (rs_order(hist_out));
    ast_out_spec : assert property (hist_out == expect_out);
  end

endmodule
