// =============================================================================
// akb_onehot_mux.v
// One-hot select of equal-width values
// =============================================================================

module akb_onehot_mux #(
    parameter integer WIDTH = 1,
    parameter integer WAYS  = 2
) (
    input  wire [      WAYS-1:0] mux_sel,
    input  wire [WAYS*WIDTH-1:0] mux_in,
    output wire [     WIDTH-1:0] mux_out
);

  // A select of zero gives zero, and more than one bit ORs the values
  reg     [WIDTH-1:0] mux_value;
  integer             index;

  always @(*) begin
    mux_value = {WIDTH{1'b0}};
    for (index = 0; index < WAYS; index = index + 1) begin
      mux_value = mux_value | ({WIDTH{mux_sel[index]}} & mux_in[index*WIDTH+:WIDTH]);
    end
  end

  assign mux_out = mux_value;

endmodule
