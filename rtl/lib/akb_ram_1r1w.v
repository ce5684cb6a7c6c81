// ============================================================================
// akb_ram_1r1w.v
// One-read one-write RAM wrapper with bit write mask
// ============================================================================

module akb_ram_1r1w #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 64,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ram_ren,
    input  wire [ADDR_W-1:0] ram_raddr,
    output wire [ WIDTH-1:0] ram_rdata,
    input  wire              ram_wen,
    input  wire [ADDR_W-1:0] ram_waddr,
    input  wire [ WIDTH-1:0] ram_wdata,
    input  wire [ WIDTH-1:0] ram_wmask
);

  // --------------------------------------------------------------------------
  // Mapping
  // --------------------------------------------------------------------------

  localparam FLOP_MAX_BITS = 4096;
  localparam USE_FLOPS = (DEPTH * WIDTH <= FLOP_MAX_BITS);
  localparam MACRO_DEPTH = 128;
  localparam MACRO_ADDR_W = 7;
  localparam MACRO_WIDTH = 64;
  localparam TILE_ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam TILE_COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam PAD_WIDTH = TILE_COLS * MACRO_WIDTH;
  localparam ROW_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W - MACRO_ADDR_W : 1;

  // Same-row collision
  wire             ram_collide = ram_ren & ram_wen & (ram_raddr == ram_waddr);
  wire [WIDTH-1:0] ram_new_mask = ram_wmask & {WIDTH{ram_collide}};

  generate
    if (USE_FLOPS) begin : g_flops

      // ----------------------------------------------------------------------
      // Flop array
      // ----------------------------------------------------------------------

      reg     [WIDTH-1:0] ram_mem     [0:DEPTH-1];
      reg     [WIDTH-1:0] ram_rdata_q;
      integer             bit_idx;

      always @(posedge clk) begin
        if (ram_wen) begin
          for (bit_idx = 0; bit_idx < WIDTH; bit_idx = bit_idx + 1) begin
            if (ram_wmask[bit_idx]) begin
              ram_mem[ram_waddr][bit_idx] <= ram_wdata[bit_idx];
            end
          end
        end
        if (ram_ren) begin
          ram_rdata_q <= (ram_mem[ram_raddr] & ~ram_new_mask) | (ram_wdata & ram_new_mask);
        end
      end

      assign ram_rdata = ram_rdata_q;

    end else begin : g_macros

      // ----------------------------------------------------------------------
      // Macro tiles
      // ----------------------------------------------------------------------

      wire [           MACRO_ADDR_W-1:0] ram_tile_raddr;
      wire [           MACRO_ADDR_W-1:0] ram_tile_waddr;
      wire [              PAD_WIDTH-1:0] ram_wdata_pad;
      wire [              PAD_WIDTH-1:0] ram_wmask_pad;
      wire [              PAD_WIDTH-1:0] ram_rdata_pad;
      wire [              TILE_ROWS-1:0] ram_rrow_hit;
      wire [              TILE_ROWS-1:0] ram_wrow_hit;
      wire [    TILE_ROWS*PAD_WIDTH-1:0] ram_tile_rdata;
      wire [(TILE_ROWS+1)*PAD_WIDTH-1:0] ram_or_chain;
      reg  [              TILE_ROWS-1:0] ram_rrow_sel_q;
      reg  [                  WIDTH-1:0] ram_byp_mask_q;
      reg  [                  WIDTH-1:0] ram_byp_data_q;
      genvar row;
      genvar col;

      // Address split
      if (ADDR_W >= MACRO_ADDR_W) begin : g_addr_full
        assign ram_tile_raddr = ram_raddr[MACRO_ADDR_W-1:0];
        assign ram_tile_waddr = ram_waddr[MACRO_ADDR_W-1:0];
      end else begin : g_addr_short
        assign ram_tile_raddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, ram_raddr};
        assign ram_tile_waddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, ram_waddr};
      end

      for (row = 0; row < TILE_ROWS; row = row + 1) begin : g_row_hit
        if (ADDR_W > MACRO_ADDR_W) begin : g_upper
          localparam [ROW_W-1:0] ROW_ID = row;
          assign ram_rrow_hit[row] = (ram_raddr[ADDR_W-1:MACRO_ADDR_W] == ROW_ID);
          assign ram_wrow_hit[row] = (ram_waddr[ADDR_W-1:MACRO_ADDR_W] == ROW_ID);
        end else begin : g_single
          assign ram_rrow_hit[row] = 1'b1;
          assign ram_wrow_hit[row] = 1'b1;
        end
      end

      // Write data and mask padding
      if (PAD_WIDTH > WIDTH) begin : g_pad
        wire [PAD_WIDTH-WIDTH-1:0] ram_unused_rdata = ram_rdata_pad[PAD_WIDTH-1:WIDTH];
        assign ram_wdata_pad = {{(PAD_WIDTH - WIDTH) {1'b0}}, ram_wdata};
        assign ram_wmask_pad = {{(PAD_WIDTH - WIDTH) {1'b0}}, ram_wmask};
      end else begin : g_no_pad
        assign ram_wdata_pad = ram_wdata;
        assign ram_wmask_pad = ram_wmask;
      end

      for (row = 0; row < TILE_ROWS; row = row + 1) begin : g_row
        wire ram_tile_ren = ram_ren & ram_rrow_hit[row];
        wire ram_tile_wen = ram_wen & ram_wrow_hit[row];

        for (col = 0; col < TILE_COLS; col = col + 1) begin : g_col
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (ram_tile_ren),
              .wen_in   (ram_tile_wen),
              .raddr_in (ram_tile_raddr),
              .waddr_in (ram_tile_waddr),
              .wdata_in (ram_wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (ram_wmask_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rdata_out(ram_tile_rdata[row*PAD_WIDTH+col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      // ----------------------------------------------------------------------
      // Read select and write bypass
      // ----------------------------------------------------------------------

      // The macro gives no defined data for bits written in the cycle they are
      // read, so those bits are taken from a copy of the write instead.
      always @(posedge clk) begin
        if (ram_ren) begin
          ram_rrow_sel_q <= ram_rrow_hit;
          ram_byp_mask_q <= ram_new_mask;
          ram_byp_data_q <= ram_wdata;
        end
      end

      assign ram_or_chain[PAD_WIDTH-1:0] = {PAD_WIDTH{1'b0}};

      for (row = 0; row < TILE_ROWS; row = row + 1) begin : g_row_mux
        assign ram_or_chain[(row+1)*PAD_WIDTH+:PAD_WIDTH] =
            ram_or_chain[row*PAD_WIDTH+:PAD_WIDTH] |
            (ram_tile_rdata[row*PAD_WIDTH+:PAD_WIDTH] & {PAD_WIDTH{ram_rrow_sel_q[row]}});
      end

      assign ram_rdata_pad = ram_or_chain[TILE_ROWS*PAD_WIDTH+:PAD_WIDTH];
      assign ram_rdata     = (ram_rdata_pad[WIDTH-1:0] & ~ram_byp_mask_q) |
                             (ram_byp_data_q & ram_byp_mask_q);

    end
  endgenerate

endmodule
