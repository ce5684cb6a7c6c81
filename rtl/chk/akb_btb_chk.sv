// =============================================================================
// akb_btb_chk.sv
// Bound checker of the main BTB
// =============================================================================

module akb_btb_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [ 31:0] ctl_key0,
    input logic [ 31:0] ctl_key1,
    input logic         ctl_sweep,
    input logic [  1:0] pipe_valid_p0,
    input logic         pipe_blank_p0,
    input logic [ 93:0] pipe_pc_p1,
    input logic         trn_btb_valid,
    input logic [  8:0] trn_btb_set,
    input logic         trn_btb_alloc,
    input logic [  3:0] trn_btb_valid_ways,
    input logic [ 63:0] trn_btb_entry,
    input logic [ 46:0] trn_btb_pc,
    input logic         trn_btb_s1_new,
    input logic [ 46:0] trn_btb_s1_target,
    input logic         btb_wr_ready,
    input logic [  1:0] btb_rd_p0,
    input logic [ 17:0] btb_set_p0,
    input logic [  1:0] btb_rd_p1,
    input logic         btb_hart_p1,
    input logic         btb_wr_go_tr,
    input logic [  1:0] btb_wr_way_tr,
    input logic [ 63:0] btb_wdata_tr,
    input logic [  7:0] btb_ram_en,
    input logic [  7:0] btb_ram_we,
    input logic [ 15:0] btb_lfsr_q,
    input logic [495:0] btb_far_table,
    input logic [  7:0] btb_way_match_p1,
    input logic [  1:0] btb_hit_p1,
    input logic [  3:0] btb_way_p1,
    input logic [  7:0] btb_valid_ways_p1,
    input logic [127:0] btb_entry_p1,
    input logic [  1:0] btb_s0_valid_p1,
    input logic [  5:0] btb_s1_type_p1,
    input logic [ 93:0] btb_s0_target_p1,
    input logic [ 93:0] btb_s1_target_p1
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "akb_defs.vh"
  `include "akb_hash.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  default clocking chk_cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int PC_W = 47;
  localparam int S1_TGT_LSB = 4;
  localparam int S1_FAR_BIT = 3;
  localparam int S1_OFF_LSB = 24;

  logic [1:0] chk_pred_read;
  logic [1:0] chk_half_read;
  logic [7:0] chk_rd_rams;
  logic chk_alloc_free;
  logic [46:0] chk_s1_pc;
  logic [46:0] chk_near_target;
  logic [3:0] chk_far_idx;

  assign chk_pred_read = pipe_valid_p0 & {2{!pipe_blank_p0}};
  assign chk_half_read[0] = (chk_pred_read[0] && !btb_set_p0[0])
                         || (chk_pred_read[1] && !btb_set_p0[9]);
  assign chk_half_read[1] = (chk_pred_read[0] && btb_set_p0[0])
                         || (chk_pred_read[1] && btb_set_p0[9]);
  assign chk_rd_rams = ({8{chk_half_read[1]}} & 8'b1010_1010)
                     | ({8{chk_half_read[0]}} & 8'b0101_0101);
  assign chk_alloc_free = trn_btb_alloc && (trn_btb_valid_ways != 4'hF);
  assign chk_s1_pc = {trn_btb_pc[46:4], trn_btb_entry[S1_OFF_LSB+:4]};
  assign chk_near_target = chk_s1_pc + {{27{btb_wdata_tr[S1_TGT_LSB+19]}},
                                        btb_wdata_tr[S1_TGT_LSB+:20]};
  assign chk_far_idx = btb_wdata_tr[S1_TGT_LSB+16+:4];

  // ---------------------------------------------------------------------------
  // P0 reads
  // ---------------------------------------------------------------------------
  ap_read_lanes :
  assert property (btb_rd_p0 == (chk_pred_read & {2{!ctl_sweep}}))
  else $error("BTB reads %b for P0 lanes %b", btb_rd_p0, chk_pred_read);

  ap_lane1_with_lane0 :
  assert property (pipe_valid_p0[1] |-> pipe_valid_p0[0])
  else $error("P0 lane 1 valid without lane 0");

  ap_lanes_apart :
  assert property (btb_rd_p0 == 2'b11 |-> btb_set_p0[0] != btb_set_p0[9])
  else $error("A and B of a pair read the same BTB half");

  ap_no_read_in_sweep :
  assert property (ctl_sweep |-> chk_pred_read == 2'b00)
  else $error("non-blank P0 block during the sweep");

  // ---------------------------------------------------------------------------
  // Write port
  // ---------------------------------------------------------------------------
  ap_ready_exact :
  assert property (btb_wr_ready == (!chk_half_read[trn_btb_set[0]] && !ctl_sweep))
  else
    $error(
        "btb_wr_ready %0d with half reads %b write half %0d sweep %0d",
        btb_wr_ready,
        chk_half_read,
        trn_btb_set[0],
        ctl_sweep
    );

  ap_write_when_ready :
  assert property (btb_wr_go_tr == (trn_btb_valid && btb_wr_ready))
  else $error("BTB write performed without the handshake");

  ap_alloc_lowest_invalid :
  assert property (btb_wr_go_tr && chk_alloc_free |-> !trn_btb_valid_ways[btb_wr_way_tr]
                   && ((~trn_btb_valid_ways & ((4'd1 << btb_wr_way_tr) - 4'd1)) == 4'd0))
  else $error("allocation took way %0d of valid ways %b", btb_wr_way_tr, trn_btb_valid_ways);

  ap_lfsr_nonzero :
  assert property (btb_lfsr_q != 16'd0)
  else $error("LFSR reached zero");

  ap_lfsr_steps_on_alloc :
  assert property (!(btb_wr_go_tr && trn_btb_alloc) |=> $stable(btb_lfsr_q))
  else $error("LFSR moved without an allocation");

  // ---------------------------------------------------------------------------
  // Slot 1 target encode
  // ---------------------------------------------------------------------------
  ap_s1_near_roundtrip :
  assert property (btb_wr_go_tr && trn_btb_s1_new && !btb_wdata_tr[S1_FAR_BIT] |->
                   chk_near_target == trn_btb_s1_target)
  else $error("near slot 1 decodes to %h, not %h", chk_near_target, trn_btb_s1_target);

  ap_s1_far_low :
  assert property (btb_wr_go_tr && trn_btb_s1_new && btb_wdata_tr[S1_FAR_BIT] |->
                   btb_wdata_tr[S1_TGT_LSB+:16] == trn_btb_s1_target[15:0])
  else $error("far slot 1 low bits differ from the target");

  ap_s1_far_region :
  assert property (btb_wr_go_tr && trn_btb_s1_new && btb_wdata_tr[S1_FAR_BIT] |=>
                   btb_far_table[$past(
      chk_far_idx
  )*31+:31] == $past(
      trn_btb_s1_target[46:16]
  ))
  else $error("far-region entry does not hold the written target region");

  // ---------------------------------------------------------------------------
  // RAM ports
  // ---------------------------------------------------------------------------
  ap_read_halves :
  assert property (!ctl_sweep |-> ((btb_ram_en & chk_rd_rams) == chk_rd_rams)
                   && ((btb_ram_we & chk_rd_rams) == 8'd0))
  else $error("P0 half reads %b give enables %b writes %b", chk_half_read, btb_ram_en, btb_ram_we);

  ap_write_one_ram :
  assert property (btb_wr_go_tr |-> $onehot(
      btb_ram_en & btb_ram_we
  ) && ((btb_ram_en & ~btb_ram_we) == chk_rd_rams))
  else $error("training write enables %b writes %b", btb_ram_en, btb_ram_we);

  ap_write_half :
  assert property (btb_wr_go_tr |-> (btb_ram_we & (trn_btb_set[0] ? 8'b0101_0101
                                                                 : 8'b1010_1010)) == 8'd0)
  else $error("training write of half %0d enables %b", trn_btb_set[0], btb_ram_we);

  ap_no_write :
  assert property (!btb_wr_go_tr && !ctl_sweep |-> btb_ram_we == 8'd0)
  else $error("BTB RAM written without a training write %b", btb_ram_we);

  ap_sweep_all :
  assert property (ctl_sweep |-> (&btb_ram_we) && (&btb_ram_en))
  else $error("sweep leaves a BTB RAM idle");

  ap_idle :
  assert property (chk_rd_rams == 8'd0 && !btb_wr_go_tr && !ctl_sweep |-> btb_ram_en == 8'd0)
  else $error("BTB RAM enabled in an idle cycle");

  // ---------------------------------------------------------------------------
  // Lookup per lane
  // ---------------------------------------------------------------------------
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    logic [ 3:0] match;
    logic [ 1:0] way;
    logic [63:0] entry;
    logic [46:0] pc;
    logic [11:0] tag;

    assign match = btb_way_match_p1[lane*4+:4];
    assign way = btb_way_p1[lane*2+:2];
    assign entry = btb_entry_p1[lane*64+:64];
    assign pc = pipe_pc_p1[lane*PC_W+:PC_W];
    assign tag = btb_hart_p1 ? akb_btb_tag(pc, ctl_key1, 1'b1) : akb_btb_tag(pc, ctl_key0, 1'b0);

    ap_hit_after_read :
    assert property (btb_hit_p1[lane] |-> $past(btb_rd_p0[lane]))
    else $error("lane %0d BTB hit without a P0 read", lane);

    ap_hit_lowest_way :
    assert property (btb_hit_p1[lane] |-> match[way] && ((match & ((4'd1 << way) - 4'd1)) == 4'd0))
    else $error("lane %0d hit way %0d of matches %b", lane, way, match);

    ap_match_valid :
    assert property ((match & ~btb_valid_ways_p1[lane*4+:4]) == 4'd0)
    else $error("lane %0d tag match on an invalid way", lane);

    ap_hit_own_tag :
    assert property (btb_hit_p1[lane] |-> entry[63:52] == tag)
    else $error("lane %0d hit entry tag %h, block tag %h", lane, entry[63:52], tag);

    ap_no_read_no_ways :
    assert property (!btb_rd_p1[lane] |-> btb_valid_ways_p1[lane*4+:4] == 4'd0)
    else $error("lane %0d valid ways without a read", lane);

    ap_miss_empty :
    assert property (!btb_hit_p1[lane] |-> entry == 64'd0 && !btb_s0_valid_p1[lane]
                     && btb_s1_type_p1[lane*3+:3] == 3'd0
                     && btb_s0_target_p1[lane*PC_W+:PC_W] == 47'd0
                     && btb_s1_target_p1[lane*PC_W+:PC_W] == 47'd0)
    else $error("lane %0d BTB miss drives slot fields", lane);

    cp_hit :
    cover property (btb_hit_p1[lane]);
    cp_hit_way3 :
    cover property (btb_hit_p1[lane] && way == 2'd3);
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cp_pair_hits :
  cover property (btb_hit_p1 == 2'b11);
  cp_pair_b_low_half :
  cover property (btb_rd_p0 == 2'b11 && !btb_set_p0[9]);
  cp_write_after_read :
  cover property (btb_rd_p0[0] ##1 btb_wr_go_tr);
  cp_write_blocked :
  cover property (trn_btb_valid && !btb_wr_ready);
  cp_write_beside_read :
  cover property (btb_wr_go_tr && btb_rd_p0[0]);
  cp_alloc_free :
  cover property (btb_wr_go_tr && chk_alloc_free);
  cp_alloc_lfsr :
  cover property (btb_wr_go_tr && trn_btb_alloc && !chk_alloc_free);
  cp_s1_near :
  cover property (btb_wr_go_tr && trn_btb_s1_new && !btb_wdata_tr[S1_FAR_BIT]);
  cp_s1_far :
  cover property (btb_wr_go_tr && trn_btb_s1_new && btb_wdata_tr[S1_FAR_BIT]);

endmodule
