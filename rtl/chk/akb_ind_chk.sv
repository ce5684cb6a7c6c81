// =============================================================================
// akb_ind_chk.sv
// Bound checker of the indirect predictor
// =============================================================================

module akb_ind_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] ctl_key0,
    input logic [31:0] ctl_key1,
    input logic        ctl_sweep,
    input logic [ 1:0] pipe_valid_p1,
    input logic        pipe_hart_p1,
    input logic        pipe_blank_p1,
    input logic [ 3:0] pipe_slot_valid_p1,
    input logic [11:0] pipe_slot_type_p1,
    input logic [ 1:0] pipe_valid_p2,
    input logic [93:0] pipe_pc_p3,
    input logic        trn_ind_valid,
    input logic [ 8:0] trn_ind_idx,
    input logic        ind_wr_ready,
    input logic [ 1:0] ind_rd_p2,
    input logic [17:0] ind_idx_p2,
    input logic [ 1:0] ind_rd_p3,
    input logic        ind_wr_go_tr,
    input logic [ 1:0] ind_ram_en,
    input logic [ 1:0] ind_ram_we,
    input logic [ 1:0] ind_hit_p3,
    input logic [67:0] ind_entry_p3,
    input logic [93:0] ind_target_p3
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

  logic [1:0] chk_want_p1;
  logic [1:0] chk_want_p2_q;
  logic [1:0] chk_half_read;
  logic [1:0] chk_hart_q;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      logic [2:0] s1_type;
      s1_type = pipe_slot_type_p1[(2*lane+1)*3+:3];
      chk_want_p1[lane] = pipe_valid_p1[lane] && !pipe_blank_p1 && pipe_slot_valid_p1[2*lane+1]
          && ((s1_type == AKB_BR_IJUMP) || (s1_type == AKB_BR_ICALL));
    end
    chk_half_read[0] = (ind_rd_p2[0] && !ind_idx_p2[0]) || (ind_rd_p2[1] && !ind_idx_p2[9]);
    chk_half_read[1] = (ind_rd_p2[0] && ind_idx_p2[0]) || (ind_rd_p2[1] && ind_idx_p2[9]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_want_p2_q <= 2'b00;
      chk_hart_q <= 2'b00;
    end else begin
      chk_want_p2_q <= chk_want_p1;
      chk_hart_q <= {chk_hart_q[0], pipe_hart_p1};
    end
  end

  // ---------------------------------------------------------------------------
  // P2 reads
  // ---------------------------------------------------------------------------
  ap_read_rule :
  assert property (ind_rd_p2 == (chk_want_p2_q & pipe_valid_p2 & {2{!ctl_sweep}}))
  else $error("P2 reads %b for P1 indirect slots %b", ind_rd_p2, chk_want_p2_q);

  ap_lanes_apart :
  assert property (ind_rd_p2 == 2'b11 |-> ind_idx_p2[0] != ind_idx_p2[9])
  else $error("A and B of a pair read the same indirect RAM");

  ap_no_read_in_sweep :
  assert property (ctl_sweep |-> !pipe_valid_p1[0] || pipe_blank_p1)
  else $error("non-blank P1 pair during the sweep");

  // ---------------------------------------------------------------------------
  // Write port
  // ---------------------------------------------------------------------------
  ap_ready_exact :
  assert property (ind_wr_ready == (!chk_half_read[trn_ind_idx[0]] && !ctl_sweep))
  else
    $error(
        "ind_wr_ready %0d with half reads %b write half %0d sweep %0d",
        ind_wr_ready,
        chk_half_read,
        trn_ind_idx[0],
        ctl_sweep
    );

  ap_write_when_ready :
  assert property (ind_wr_go_tr == (trn_ind_valid && ind_wr_ready))
  else $error("indirect write performed without the handshake");

  // ---------------------------------------------------------------------------
  // RAM ports
  // ---------------------------------------------------------------------------
  ap_read_halves :
  assert property (!ctl_sweep |-> ((ind_ram_en & ~ind_ram_we) == chk_half_read))
  else $error("P2 half reads %b give enables %b writes %b", chk_half_read, ind_ram_en, ind_ram_we);

  ap_write_one_ram :
  assert property (ind_wr_go_tr |-> (ind_ram_en & ind_ram_we) == (trn_ind_idx[0] ? 2'b10 : 2'b01))
  else $error("training write enables %b writes %b", ind_ram_en, ind_ram_we);

  ap_no_write :
  assert property (!ind_wr_go_tr && !ctl_sweep |-> ind_ram_we == 2'd0)
  else $error("indirect RAM written without a training write %b", ind_ram_we);

  ap_sweep_both :
  assert property (ctl_sweep |-> (&ind_ram_we) && (&ind_ram_en))
  else $error("sweep leaves an indirect RAM idle");

  ap_idle :
  assert property (ind_rd_p2 == 2'b00 && !ind_wr_go_tr && !ctl_sweep |-> ind_ram_en == 2'd0)
  else $error("indirect RAM enabled in an idle cycle");

  // ---------------------------------------------------------------------------
  // P3 lookup per lane
  // ---------------------------------------------------------------------------
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    logic [46:0] pc;
    logic [10:0] tag;
    logic [33:0] entry;

    assign pc = pipe_pc_p3[lane*47+:47];
    assign tag = chk_hart_q[1] ? akb_ind_tag(pc, ctl_key1, 1'b1) : akb_ind_tag(pc, ctl_key0, 1'b0);
    assign entry = ind_entry_p3[lane*34+:34];

    ap_read_to_p3 :
    assert property (ind_rd_p3[lane] == $past(ind_rd_p2[lane]))
    else $error("lane %0d P3 read flag does not follow P2", lane);

    ap_hit_rule :
    assert property (ind_hit_p3[lane] == (ind_rd_p3[lane] && entry[AKB_IE_TAG_LSB+:11] == tag))
    else
      $error(
          "lane %0d hit %0d with entry tag %h, block tag %h",
          lane,
          ind_hit_p3[lane],
          entry[AKB_IE_TAG_LSB+:11],
          tag
      );

    ap_no_read_zero :
    assert property (!ind_rd_p3[lane] |-> entry == 34'd0)
    else $error("lane %0d indirect entry without a read", lane);

    ap_target_region :
    assert property (ind_target_p3[lane*47+21+:26] == pc[46:21])
    else $error("lane %0d indirect target leaves the block's 4 MiB region", lane);

    cp_hit :
    cover property (ind_hit_p3[lane]);
    cp_miss :
    cover property (ind_rd_p3[lane] && !ind_hit_p3[lane]);
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cp_pair_reads :
  cover property (ind_rd_p2 == 2'b11);
  cp_read_killed :
  cover property (chk_want_p2_q != 2'b00 && pipe_valid_p2 == 2'b00);
  cp_write :
  cover property (ind_wr_go_tr);
  cp_write_blocked :
  cover property (trn_ind_valid && !ind_wr_ready);
  cp_write_beside_read :
  cover property (ind_wr_go_tr && ind_rd_p2 != 2'b00);
  cp_read_after_write :
  cover property (ind_wr_go_tr ##1 ind_rd_p2 != 2'b00);

endmodule
