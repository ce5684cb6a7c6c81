// =============================================================================
// akb_ram_sp.v
// Single-port RAM wrapper, flops or ASAP7 macros
// =============================================================================

module akb_ram_sp #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 64,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ram_en,
    input  wire              ram_we,
    input  wire [ADDR_W-1:0] ram_addr,
    input  wire [ WIDTH-1:0] ram_wdata,
    output wire [ WIDTH-1:0] ram_rdata
);

  // --------------------------------------------------------------------------
  // Mapping
  // --------------------------------------------------------------------------

  localparam FLOP_MAX_BITS = 4096;
  localparam USE_FLOPS = (DEPTH * WIDTH <= FLOP_MAX_BITS);
  localparam MACRO_DEPTH = 256;
  localparam MACRO_ADDR_W = 8;
  localparam MACRO_WIDTH = (WIDTH <= 34) ? 34 : 64;
  localparam TILE_ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam TILE_COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam PAD_WIDTH = TILE_COLS * MACRO_WIDTH;
  localparam ROW_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W - MACRO_ADDR_W : 1;

  wire ram_rd = ram_en & ~ram_we;

  generate
    if (USE_FLOPS) begin : g_flops

      // ----------------------------------------------------------------------
      // Flop array
      // ----------------------------------------------------------------------

      reg  [WIDTH-1:0] ram_mem     [0:DEPTH-1];
      reg  [WIDTH-1:0] ram_rdata_q;
      wire             ram_wr;

      assign ram_wr = ram_en & ram_we;

      always @(posedge clk) begin
        if (ram_wr) begin
          ram_mem[ram_addr] <= ram_wdata;
        end
        if (ram_rd) begin
          ram_rdata_q <= ram_mem[ram_addr];
        end
      end

      assign ram_rdata = ram_rdata_q;

    end else begin : g_macros

      // ----------------------------------------------------------------------
      // Macro tiles
      // ----------------------------------------------------------------------

      wire [           MACRO_ADDR_W-1:0] ram_tile_addr;
      wire [              PAD_WIDTH-1:0] ram_wdata_pad;
      wire [              PAD_WIDTH-1:0] ram_rdata_pad;
      wire [              TILE_ROWS-1:0] ram_row_hit;
      wire [    TILE_ROWS*PAD_WIDTH-1:0] ram_tile_rdata;
      wire [(TILE_ROWS+1)*PAD_WIDTH-1:0] ram_or_chain;
      reg  [              TILE_ROWS-1:0] ram_row_sel_q;
      genvar row;
      genvar col;

      // Address split
      if (ADDR_W >= MACRO_ADDR_W) begin : g_addr_full
        assign ram_tile_addr = ram_addr[MACRO_ADDR_W-1:0];
      end else begin : g_addr_short
        assign ram_tile_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, ram_addr};
      end

      for (row = 0; row < TILE_ROWS; row = row + 1) begin : g_row_hit
        if (ADDR_W > MACRO_ADDR_W) begin : g_upper
          localparam [ROW_W-1:0] ROW_ID = row;
          assign ram_row_hit[row] = (ram_addr[ADDR_W-1:MACRO_ADDR_W] == ROW_ID);
        end else begin : g_single
          assign ram_row_hit[row] = 1'b1;
        end
      end

      // Write data padding
      if (PAD_WIDTH > WIDTH) begin : g_pad
        wire [PAD_WIDTH-WIDTH-1:0] ram_unused_rdata = ram_rdata_pad[PAD_WIDTH-1:WIDTH];
        assign ram_wdata_pad = {{(PAD_WIDTH - WIDTH) {1'b0}}, ram_wdata};
      end else begin : g_no_pad
        assign ram_wdata_pad = ram_wdata;
      end

      for (row = 0; row < TILE_ROWS; row = row + 1) begin : g_row
        wire ram_tile_ce = ram_en & ram_row_hit[row];

        for (col = 0; col < TILE_COLS; col = col + 1) begin : g_col
          if (MACRO_WIDTH == 34) begin : g_narrow
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (ram_tile_ce),
                .we_in  (ram_we),
                .addr_in(ram_tile_addr),
                .wd_in  (ram_wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (ram_tile_rdata[row*PAD_WIDTH+col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else begin : g_wide
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (ram_tile_ce),
                .we_in  (ram_we),
                .addr_in(ram_tile_addr),
                .wd_in  (ram_wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (ram_tile_rdata[row*PAD_WIDTH+col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        end
      end

      // ----------------------------------------------------------------------
      // Read row select
      // ----------------------------------------------------------------------

      // The select moves only on a read, so the output holds across writes
      // and idle cycles for as long as the macro outputs do.
      always @(posedge clk) begin
        if (ram_rd) begin
          ram_row_sel_q <= ram_row_hit;
        end
      end

      assign ram_or_chain[PAD_WIDTH-1:0] = {PAD_WIDTH{1'b0}};

      for (row = 0; row < TILE_ROWS; row = row + 1) begin : g_row_mux
        assign ram_or_chain[(row+1)*PAD_WIDTH+:PAD_WIDTH] =
            ram_or_chain[row*PAD_WIDTH+:PAD_WIDTH] |
            (ram_tile_rdata[row*PAD_WIDTH+:PAD_WIDTH] & {PAD_WIDTH{ram_row_sel_q[row]}});
      end

      assign ram_rdata_pad = ram_or_chain[TILE_ROWS*PAD_WIDTH+:PAD_WIDTH];
      assign ram_rdata     = ram_rdata_pad[WIDTH-1:0];

    end
  endgenerate

endmodule
