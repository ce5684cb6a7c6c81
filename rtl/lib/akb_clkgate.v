// =============================================================================
// akb_clkgate.v
// Integrated clock gate, ASAP7 cell or behavioural latch
// =============================================================================

module akb_clkgate (
    input  wire clk_i,
    input  wire en_i,
    input  wire test_en_i,
    output wire clk_o
);

`ifdef AKB_ASAP7_CELLS

  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );

`else

  // Enable latch, open while the clock is low
  reg clk_en_lat;

  always @(clk_i or en_i or test_en_i) begin
    if (!clk_i) begin
      clk_en_lat <= en_i | test_en_i;
    end
  end

  assign clk_o = clk_i & clk_en_lat;

`endif

endmodule
