// =============================================================================
// akb_rst_sync.v
// Reset synchronizer, asynchronous assert and synchronous release
// =============================================================================

module akb_rst_sync (
    input  wire clk,
    input  wire rst_async_n,
    output wire rst_sync_n
);

  reg rst_meta_q;
  reg rst_sync_q;

  always @(posedge clk or negedge rst_async_n) begin
    if (!rst_async_n) begin
      rst_meta_q <= 1'b0;
      rst_sync_q <= 1'b0;
    end else begin
      rst_meta_q <= 1'b1;
      rst_sync_q <= rst_meta_q;
    end
  end

  assign rst_sync_n = rst_sync_q;

endmodule
