// =============================================================================
// akb_l0_chk.sv
// Bound checker of the L0 predictor
// =============================================================================

module akb_l0_chk #(
    parameter int LE_W         = 215,
    parameter int LE_PC_LSB    = 0,
    parameter int LE_END_BIT   = 56,
    parameter int LE_S0V_BIT   = 57,
    parameter int LE_S0CTR_LSB = 62,
    parameter int LE_S0TGT_LSB = 64,
    parameter int LE_S1TYP_LSB = 111,
    parameter int LE_S1OFF_LSB = 114,
    parameter int LE_S1CMP_BIT = 118,
    parameter int LE_S1CTR_LSB = 119,
    parameter int LE_S1TGT_LSB = 121,
    parameter int LE_NEXT_LSB  = 168
) (
    input logic            clk,
    input logic            rst_n,
    input logic            ctl_sweep,
    input logic            pipe_valid_p0,
    input logic            pipe_blank_p0,
    input logic [    31:0] l0_match_p0,
    input logic            l0_hit_p0,
    input logic [    46:0] l0_next_pc_p0,
    input logic [LE_W-1:0] l0_hit_entry_p0,
    input logic            l0_cmt_p4,
    input logic [    31:0] l0_cmt_match_p4,
    input logic            l0_wr_p4,
    input logic [     4:0] l0_wr_idx_p4,
    input logic [     4:0] l0_victim_p4,
    input logic [    31:0] l0_valid_q,
    input logic [    30:0] l0_lru_q
);

  default clocking chk_cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam logic [2:0] BR_NONE = 3'd0;
  localparam logic [2:0] BR_COND = 3'd1;

  // ---------------------------------------------------------------------------
  // Next PC of an entry, from its fields
  // ---------------------------------------------------------------------------
  logic [46:0] chk_pc;
  logic [ 2:0] chk_s1_type;
  logic [ 4:0] chk_fall_off;
  logic [42:0] chk_region_inc;
  logic [46:0] chk_next;

  assign chk_pc = l0_hit_entry_p0[LE_PC_LSB+:47];
  assign chk_s1_type = l0_hit_entry_p0[LE_S1TYP_LSB+:3];
  assign chk_region_inc = chk_pc[46:4] + 43'd1;
  assign chk_fall_off   = {1'b0, l0_hit_entry_p0[LE_S1OFF_LSB+:4]}
                        + (l0_hit_entry_p0[LE_S1CMP_BIT] ? 5'd1 : 5'd2);

  always_comb begin
    if (l0_hit_entry_p0[LE_S0V_BIT] && l0_hit_entry_p0[LE_S0CTR_LSB+1]) begin
      chk_next = l0_hit_entry_p0[LE_S0TGT_LSB+:47];
    end else if (chk_s1_type != BR_NONE
                 && (chk_s1_type != BR_COND || l0_hit_entry_p0[LE_S1CTR_LSB+1])) begin
      chk_next = l0_hit_entry_p0[LE_S1TGT_LSB+:47];
    end else if (chk_s1_type != BR_NONE && l0_hit_entry_p0[LE_END_BIT]) begin
      chk_next = {chk_fall_off[4] ? chk_region_inc : chk_pc[46:4], chk_fall_off[3:0]};
    end else begin
      chk_next = {chk_region_inc, 4'd0};
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------
  ap_one_match_p0 :
  assert property ($onehot0(l0_match_p0))
  else $error("several L0 entries match the P0 tag: %b", l0_match_p0);

  ap_hit_issued :
  assert property (l0_hit_p0 |-> pipe_valid_p0 && !pipe_blank_p0)
  else $error("L0 hit without an issued non-blank block");

  ap_match_valid :
  assert property ((l0_match_p0 & ~l0_valid_q) == 32'd0)
  else $error("L0 tag match on an invalid entry");

  ap_stored_next_pc :
  assert property (l0_hit_p0 |-> l0_next_pc_p0 == chk_next)
  else $error("stored next PC %h, entry fields give %h", l0_next_pc_p0, chk_next);

  // ---------------------------------------------------------------------------
  // Commit update
  // ---------------------------------------------------------------------------
  ap_one_match_cmt :
  assert property ($onehot0(l0_cmt_match_p4))
  else $error("several L0 entries match the commit tag: %b", l0_cmt_match_p4);

  ap_write_on_commit :
  assert property (l0_wr_p4 |-> l0_cmt_p4 && !ctl_sweep)
  else $error("L0 write without a non-blank commit");

  ap_written_valid :
  assert property (l0_wr_p4 |=> l0_valid_q[$past(l0_wr_idx_p4)])
  else $error("written L0 entry not valid");

  ap_victim_not_touched :
  assert property (l0_wr_p4 |=> l0_victim_p4 != $past(l0_wr_idx_p4))
  else $error("pseudo-LRU victim %0d is the entry just touched", l0_victim_p4);

  ap_sweep_clears :
  assert property (ctl_sweep |=> l0_valid_q == 32'd0 && l0_lru_q == 31'd0)
  else $error("sweep left L0 state");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cp_hit :
  cover property (l0_hit_p0);
  cp_alloc :
  cover property (l0_wr_p4 && l0_cmt_match_p4 == 32'd0);
  cp_update :
  cover property (l0_wr_p4 && l0_cmt_match_p4 != 32'd0);
  cp_full :
  cover property (&l0_valid_q);
  cp_alloc_full :
  cover property ((&l0_valid_q) && l0_wr_p4 && l0_cmt_match_p4 == 32'd0);

endmodule
