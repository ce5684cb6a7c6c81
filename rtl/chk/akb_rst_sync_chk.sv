// =============================================================================
// akb_rst_sync_chk.sv
// Bound checker for the reset synchronizer
// =============================================================================

module akb_rst_sync_chk (
    input logic clk,
    input logic rst_async_n,
    input logic rst_sync_n
);

  default clocking chk_cb @(posedge clk);
  endclocking

  ap_assert_follows :
  assert property (!rst_async_n |-> !rst_sync_n)
  else $error("rst_sync_n high while rst_async_n low");

  ap_release_late :
  assert property ($rose(rst_sync_n) |-> ($past(rst_async_n, 1) && $past(rst_async_n, 2)))
  else $error("rst_sync_n released before two clocks of rst_async_n high");

  ap_release_bound :
  assert property (rst_async_n [* 3] |-> rst_sync_n)
  else $error("rst_sync_n still low three clocks after release");

  cp_release :
  cover property ($rose(rst_sync_n));

endmodule
