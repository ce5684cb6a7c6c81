// =============================================================================
// fakeregfile_128x64.v
// Simulation model of the 128x64 1R1W register file macro
// =============================================================================

module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire        ren_in,
    input  wire        wen_in,
    input  wire [ 6:0] raddr_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    output reg  [63:0] rdata_out
);

  // Contents and output start unknown, as in silicon
  reg     [63:0] mem                                                                [0:127];

  // Bits written at the address being read in the same cycle read as
  // unknown. The model assumes rclk and wclk are the same clock.
  wire    [63:0] rd_collide = (wen_in && (waddr_in == raddr_in)) ? wmask_in : 64'd0;

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= (mem[raddr_in] & ~rd_collide) | ({64{1'bx}} & rd_collide);
    end
  end

  // Write port. Verilator has no unknown mask bits and writes whole words.
  // Other simulators write bit by bit, so that a bit under an unknown mask
  // bit keeps its value.
`ifdef VERILATOR
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end
`else
  integer wr_bit;

  always @(posedge wclk) begin
    if (wen_in) begin
      for (wr_bit = 0; wr_bit < 64; wr_bit = wr_bit + 1) begin
        if (wmask_in[wr_bit]) begin
          mem[waddr_in][wr_bit] <= wdata_in[wr_bit];
        end
      end
    end
  end
`endif

endmodule
