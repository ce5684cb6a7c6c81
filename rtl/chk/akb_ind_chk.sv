// =============================================================================
// akb_ind_chk.sv
// Bound checker of the indirect predictor
// =============================================================================

module akb_ind_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        ctl_sweep,
    input logic        pipe_valid_p1,
    input logic        pipe_blank_p1,
    input logic [46:0] pipe_pc_p3,
    input logic        trn_ind_valid,
    input logic [ 8:0] trn_ind_idx,
    input logic        ind_wr_ready,
    input logic        ind_rd_p1,
    input logic [ 8:0] ind_idx_p1,
    input logic        ind_wr_go_tr,
    input logic [ 1:0] ind_ram_en,
    input logic [ 1:0] ind_ram_we,
    input logic        ind_hit_p3,
    input logic [46:0] ind_target_p3
);

  default clocking chk_cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic chk_pred_read;
  logic chk_same_ram;
  logic [1:0] chk_rd_ram;

  assign chk_pred_read = pipe_valid_p1 && !pipe_blank_p1;
  assign chk_same_ram = ind_idx_p1[8] == trn_ind_idx[8];
  assign chk_rd_ram = ind_idx_p1[8] ? 2'b10 : 2'b01;

  // ---------------------------------------------------------------------------
  // Write port
  // ---------------------------------------------------------------------------
  ap_ready_exact :
  assert property (ind_wr_ready == (!(chk_pred_read && chk_same_ram) && !ctl_sweep))
  else
    $error("ind_wr_ready %0d with P1 read %0d same RAM %0d sweep %0d", ind_wr_ready,
           chk_pred_read, chk_same_ram, ctl_sweep);

  ap_write_when_ready :
  assert property (ind_wr_go_tr == (trn_ind_valid && ind_wr_ready))
  else $error("indirect write performed without the handshake");

  ap_no_read_in_sweep :
  assert property (ctl_sweep |-> !chk_pred_read)
  else $error("non-blank P1 block during the sweep");

  // ---------------------------------------------------------------------------
  // RAM ports
  // ---------------------------------------------------------------------------
  ap_read_one_ram :
  assert property (ind_rd_p1 |-> ((ind_ram_en & ~ind_ram_we) == chk_rd_ram))
  else $error("P1 read enables %b writes %b", ind_ram_en, ind_ram_we);

  ap_write_one_ram :
  assert property (ind_wr_go_tr |-> $onehot(ind_ram_en & ind_ram_we)
                   && ((ind_ram_en & ~ind_ram_we) == (ind_rd_p1 ? chk_rd_ram : 2'd0)))
  else $error("training write enables %b writes %b", ind_ram_en, ind_ram_we);

  ap_no_write :
  assert property (!ind_wr_go_tr && !ctl_sweep |-> ind_ram_we == 2'd0)
  else $error("indirect RAM written without a training write %b", ind_ram_we);

  ap_sweep_both :
  assert property (ctl_sweep |-> (&ind_ram_we) && (&ind_ram_en))
  else $error("sweep leaves an indirect RAM idle");

  ap_idle :
  assert property (!ind_rd_p1 && !ind_wr_go_tr && !ctl_sweep |-> ind_ram_en == 2'd0)
  else $error("indirect RAM enabled in an idle cycle");

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------
  ap_hit_after_read :
  assert property (ind_hit_p3 |-> $past(ind_rd_p1, 2))
  else $error("indirect hit without a P1 read two cycles before");

  ap_target_region :
  assert property (ind_target_p3[46:21] == pipe_pc_p3[46:21])
  else $error("indirect target leaves the block's 4 MiB region");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cp_hit :
  cover property (ind_hit_p3);
  cp_write :
  cover property (ind_wr_go_tr);
  cp_write_blocked :
  cover property (trn_ind_valid && !ind_wr_ready);
  cp_write_beside_read :
  cover property (ind_wr_go_tr && ind_rd_p1);
  cp_read_after_write :
  cover property (ind_wr_go_tr ##1 ind_rd_p1);

endmodule
