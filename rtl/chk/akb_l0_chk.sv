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
    input logic              clk,
    input logic              rst_n,
    input logic              ctl_sweep,
    input logic [       1:0] pipe_valid_p0,
    input logic              pipe_hart_p0,
    input logic [     187:0] pipe_hart_pc_p0,
    input logic              pipe_blank_p0,
    input logic [       1:0] ftq_rd_valid_rd,
    input logic [      31:0] ctl_key0,
    input logic [      31:0] ctl_key1,
    input logic [       1:0] pipe_cmt_valid,
    input logic              pipe_cmt_hart,
    input logic [       1:0] pipe_cmt_blank,
    input logic [      63:0] l0_match_p0,
    input logic [       1:0] l0_hit_p0,
    input logic [      93:0] l0_next_pc_p0,
    input logic [       1:0] l0_an_valid_p0,
    input logic              l0_a_leave_p0,
    input logic [2*LE_W-1:0] l0_hit_entry_p0,
    input logic [       1:0] l0_cmt_p4,
    input logic [      31:0] l0_match0_p4,
    input logic [      31:0] l0_match1_p4,
    input logic [      93:0] l0_cmt_pc_p4,
    input logic              l0_hit0_p4,
    input logic              l0_hit1_p4,
    input logic              l0_wr0_p4,
    input logic              l0_wr1_p4,
    input logic [       4:0] l0_wr_idx0_p4,
    input logic [       4:0] l0_wr_idx1_p4,
    input logic [       4:0] l0_victim0_p4,
    input logic [       4:0] l0_victim1_p4,
    input logic [      31:0] l0_valid_q,
    input logic [      31:0] l0_an_valid_q,
    input logic [      31:0] l0_an_live,
    input logic [      31:0] l0_an_clr0_q,
    input logic [      31:0] l0_an_clr1_q,
    input logic              l0_an_keep0_q,
    input logic              l0_an_keep1_q,
    input logic [      31:0] l0_wr_hot0_p4,
    input logic [      31:0] l0_wr_hot1_p4,
    input logic              l0_keep0_p4,
    input logic              l0_keep1_p4,
    input logic              l0_an_set0_p4,
    input logic              l0_an_set1_p4,
    input logic [      31:0] l0_rec_hot_p4,
    input logic [      31:0] l0_rec_hot0_p4,
    input logic [      30:0] l0_lru_q,
    input logic [       1:0] l0_rec_valid_q
);

  default clocking chk_cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam logic [2:0] BR_NONE = 3'd0;
  localparam logic [2:0] BR_COND = 3'd1;

  // ---------------------------------------------------------------------------
  // Next PC of an entry, from its fields
  // ---------------------------------------------------------------------------
  function automatic logic [46:0] chk_next_of(input logic [LE_W-1:0] entry);
    logic [46:0] pc;
    logic [ 2:0] s1_type;
    logic [ 4:0] fall_off;
    logic [42:0] region_inc;
    pc = entry[LE_PC_LSB+:47];
    s1_type = entry[LE_S1TYP_LSB+:3];
    region_inc = pc[46:4] + 43'd1;
    fall_off = {1'b0, entry[LE_S1OFF_LSB+:4]} + (entry[LE_S1CMP_BIT] ? 5'd1 : 5'd2);
    if (entry[LE_S0V_BIT] && entry[LE_S0CTR_LSB+1]) begin
      return entry[LE_S0TGT_LSB+:47];
    end else if (s1_type != BR_NONE && (s1_type != BR_COND || entry[LE_S1CTR_LSB+1])) begin
      return entry[LE_S1TGT_LSB+:47];
    end else if (s1_type != BR_NONE && entry[LE_END_BIT]) begin
      return {fall_off[4] ? region_inc : pc[46:4], fall_off[3:0]};
    end
    return {region_inc, 4'd0};
  endfunction

  // ---------------------------------------------------------------------------
  // Match ports
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l < 2; l++) begin : g_port
    ap_one_match_p0 :
    assert property ($onehot0(l0_match_p0[l*32+:32]))
    else $error("several L0 entries match the P0 tag of lane %0d: %b", l, l0_match_p0[l*32+:32]);

    ap_hit_issued :
    assert property (l0_hit_p0[l] |-> pipe_valid_p0[l] && !pipe_blank_p0)
    else $error("L0 hit on lane %0d without an issued non-blank block", l);

    ap_match_valid :
    assert property ((l0_match_p0[l*32+:32] & ~l0_valid_q) == 32'd0)
    else $error("L0 tag match on an invalid entry at lane %0d", l);

    ap_stored_next_pc :
    assert property (l0_hit_p0[l] |-> l0_next_pc_p0[l*47+:47] == chk_next_of(
        l0_hit_entry_p0[l*LE_W+:LE_W]
    ))
    else
      $error(
          "lane %0d stored next PC %h disagrees with the entry fields", l, l0_next_pc_p0[l*47+:47]
      );

    ap_an_hit :
    assert property (l0_an_valid_p0[l] |-> l0_hit_p0[l])
    else $error("after-next PC valid on lane %0d without a hit", l);

    cp_hit :
    cover property (l0_hit_p0[l]);

    cp_an_hit :
    cover property (l0_an_valid_p0[l]);
  end

  cp_both_hit :
  cover property (l0_hit_p0 == 2'b11);

  // A's next PC against the B of the picked hart's candidate
  logic [46:0] chk_cand_b;

  assign chk_cand_b = pipe_hart_pc_p0[pipe_hart_p0*94+47+:47];

  ap_a_leave :
  assert property (l0_a_leave_p0 == (l0_hit_p0[0] && (l0_next_pc_p0[46:0] != chk_cand_b)))
  else
    $error(
        "A leave flag %b, with hit %b, L0 next PC %h and candidate B %h",
        l0_a_leave_p0,
        l0_hit_p0[0],
        l0_next_pc_p0[46:0],
        chk_cand_b
    );

  cp_a_leave_pair :
  cover property (l0_a_leave_p0 && pipe_valid_p0[1]);

  cp_a_stay_pair :
  cover property (l0_hit_p0[0] && !l0_a_leave_p0 && pipe_valid_p0[1]);

  // ---------------------------------------------------------------------------
  // Commit update
  // ---------------------------------------------------------------------------
  ap_lane_order :
  assert property (l0_cmt_p4[1] |-> l0_cmt_p4[0])
  else $error("L0 applies lane 1 without lane 0");

  // The commit search takes its hart and key match one cycle ahead, which holds
  // only while the key of the committing hart stays put under a real block
  ap_key_held_cmt :
  assert property (|(pipe_cmt_valid & ~pipe_cmt_blank)
                   |=> $past(pipe_cmt_hart) ? $stable(ctl_key1) : $stable(ctl_key0))
  else $error("hart %0d key changed under a non-blank commit block", $past(pipe_cmt_hart));

  ap_one_match_cmt0 :
  assert property ($onehot0(l0_match0_p4))
  else $error("several L0 entries match the lane 0 commit tag: %b", l0_match0_p4);

  ap_one_match_cmt1 :
  assert property ($onehot0(l0_match1_p4))
  else $error("several L0 entries match the lane 1 commit tag: %b", l0_match1_p4);

  // The lane 1 search relies on the halves of a pair: lane 0 never writes an
  // entry with lane 1's PC
  ap_pair_halves_cmt :
  assert property (l0_cmt_p4[1] |-> l0_cmt_pc_p4[51] != l0_cmt_pc_p4[4])
  else $error("L0 applies a pair whose two blocks lie in one half, PC %h", l0_cmt_pc_p4[46:0]);

  ap_write_on_commit :
  assert property ((!l0_wr0_p4 || l0_cmt_p4[0]) && (!l0_wr1_p4 || l0_cmt_p4[1])
                   && !(l0_wr0_p4 && ctl_sweep))
  else $error("L0 write without a non-blank commit");

  ap_lane1_victim :
  assert property (l0_wr0_p4 && l0_wr1_p4 && !l0_hit1_p4 |-> l0_wr_idx1_p4 != l0_wr_idx0_p4)
  else $error("lane 1 allocation took the entry that lane 0 wrote");

  ap_written_valid :
  assert property (l0_wr0_p4 |=> l0_valid_q[$past(l0_wr_idx0_p4)])
  else $error("written L0 entry not valid");

  ap_written_valid1 :
  assert property (l0_wr1_p4 |=> l0_valid_q[$past(l0_wr_idx1_p4)])
  else $error("L0 entry written by lane 1 not valid");

  ap_victim_not_touched :
  assert property (l0_wr1_p4 |=> l0_victim0_p4 != $past(l0_wr_idx1_p4))
  else $error("pseudo-LRU victim %0d is the entry just touched", l0_victim0_p4);

  ap_victim_not_touched0 :
  assert property (l0_wr0_p4 && !l0_wr1_p4 |=> l0_victim0_p4 != $past(l0_wr_idx0_p4))
  else $error("pseudo-LRU victim %0d is the entry just touched", l0_victim0_p4);

  ap_victim1_after_touch :
  assert property (!l0_wr0_p4 |-> l0_victim1_p4 == l0_victim0_p4)
  else $error("lane 1 victim moved without a lane 0 touch");

  ap_an_valid_entry :
  assert property ((l0_an_valid_q & ~l0_valid_q) == 32'd0)
  else $error("after-next PC valid on an invalid entry");

  ap_sweep_clears :
  assert property (ctl_sweep |=> l0_valid_q == 32'd0 && l0_lru_q == 31'd0 && l0_an_valid_q == 32'd0
                                 && l0_rec_valid_q == 2'b00 && l0_an_clr0_q == 32'd0
                                 && l0_an_clr1_q == 32'd0)
  else $error("sweep left L0 state");

  // ---------------------------------------------------------------------------
  // Pending after-next clears
  // ---------------------------------------------------------------------------
  // Reference after-next valid bits, written by the four steps of a commit in
  // their order in the cycle of the commit
  logic [31:0] chk_an_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_an_valid_q <= 32'd0;
    end else if (ctl_sweep) begin
      chk_an_valid_q <= 32'd0;
    end else begin
      for (int i = 0; i < 32; i++) begin
        if (l0_wr_hot1_p4[i] && !l0_keep1_p4) begin
          chk_an_valid_q[i] <= 1'b0;
        end else if (l0_an_set1_p4 && l0_rec_hot0_p4[i]) begin
          chk_an_valid_q[i] <= 1'b1;
        end else if (l0_wr_hot0_p4[i] && !l0_keep0_p4) begin
          chk_an_valid_q[i] <= 1'b0;
        end else if (l0_an_set0_p4 && l0_rec_hot_p4[i]) begin
          chk_an_valid_q[i] <= 1'b1;
        end
      end
    end
  end

  wire [31:0] chk_an_drop = (l0_an_clr0_q & {32{!l0_an_keep0_q}})
                          | (l0_an_clr1_q & {32{!l0_an_keep1_q}});

  ap_an_live :
  assert property (l0_an_live == chk_an_valid_q)
  else
    $error("after-next valid bits %h differ from the ordered steps %h", l0_an_live, chk_an_valid_q);

  ap_an_live_entry :
  assert property ((l0_an_live & ~l0_valid_q) == 32'd0)
  else $error("after-next PC live on an invalid entry");

  ap_an_clr_one :
  assert property ($onehot0(l0_an_clr0_q) && $onehot0(l0_an_clr1_q))
  else $error("pending after-next clear of several entries in one lane");

  ap_an_clr_written :
  assert property (((l0_an_clr0_q | l0_an_clr1_q) & ~l0_valid_q) == 32'd0)
  else $error("pending after-next clear of an entry that is not valid");

  ap_an_clr_lanes :
  assert property ((l0_an_clr0_q & l0_an_clr1_q) == 32'd0)
  else $error("both lanes hold a pending after-next clear of one entry");

  for (genvar h = 0; h < 2; h++) begin : g_record
    ap_redirect_clears :
    assert property (ftq_rd_valid_rd[h] |=> !l0_rec_valid_q[h])
    else $error("hart %0d record survives a redirect", h);
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cp_alloc :
  cover property (l0_wr0_p4 && !l0_hit0_p4);
  cp_update :
  cover property (l0_wr0_p4 && l0_hit0_p4);
  cp_two_writes :
  cover property (l0_wr0_p4 && l0_wr1_p4);
  cp_full :
  cover property (&l0_valid_q);
  cp_alloc_full :
  cover property ((&l0_valid_q) && l0_wr0_p4 && !l0_hit0_p4);
  cp_an_clr_kept :
  cover property (|(l0_an_clr0_q | l0_an_clr1_q) && (l0_an_keep0_q || l0_an_keep1_q));
  cp_an_clr_live :
  cover property (|(l0_an_valid_q & chk_an_drop));
  cp_an_clr_lookup :
  cover property (|({chk_an_drop, chk_an_drop} & l0_match_p0) && l0_hit_p0 != 2'b00);

endmodule
