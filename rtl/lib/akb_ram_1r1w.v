// =============================================================================
// akb_ram_1r1w.v
// One-read one-write RAM wrapper with bit write mask
// =============================================================================

module akb_ram_1r1w #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 64,
    parameter ADDR_W    = 8,
    parameter PACKED    = 0,
    parameter LATE_READ = 0
) (
    input  wire              clk,
    input  wire              ram_ren,
    input  wire [ADDR_W-1:0] ram_raddr,
    input  wire              ram_late_ren,
    input  wire [ADDR_W-1:0] ram_late_raddr,
    output wire [ WIDTH-1:0] ram_rdata,
    output wire [ WIDTH-1:0] ram_held_rdata,
    input  wire              ram_wen,
    input  wire [ADDR_W-1:0] ram_waddr,
    input  wire [ WIDTH-1:0] ram_wdata,
    input  wire [ WIDTH-1:0] ram_wmask
);

  // --------------------------------------------------------------------------
  // Mapping
  // --------------------------------------------------------------------------

  // PACKED asks for one 64x64 register file with several rows side by side
  // in each word, for small RAMs that would otherwise stay in flops. A row
  // wider than half a word takes the whole word, one row per word.
  localparam FLOP_MAX_BITS = 4096;
  localparam USE_FLOPS = (PACKED == 0) && (DEPTH * WIDTH <= FLOP_MAX_BITS);
  localparam PACK_WORDS = 64;
  localparam PACK_WORD_W = 6;
  localparam PACK_BITS = 64;
  localparam PACK_WHOLE = (PACKED != 0) && (WIDTH > PACK_BITS / 2);
  localparam PACK_LANES = (WIDTH <= 16) ? 4 : (WIDTH <= 32) ? 2 : 1;
  localparam WHOLE_FITS = (WIDTH <= PACK_BITS) && (DEPTH <= PACK_WORDS) && (ADDR_W <= PACK_WORD_W);
  localparam PACK_LANE_W = (PACK_LANES == 4) ? 2 : 1;
  localparam PACK_ADDR_W = PACK_WORD_W + PACK_LANE_W;
  localparam PACK_USED = PACK_LANES * WIDTH;
  localparam PACK_FITS = (WIDTH <= PACK_BITS / 2) && (DEPTH <= PACK_WORDS * PACK_LANES) &&
                         (ADDR_W <= PACK_ADDR_W);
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
    // Late reads exist only in the flop array
    if ((LATE_READ != 0) && !USE_FLOPS) begin : g_late_no_flops
      akb_ram_1r1w_late_read_needs_flops u_no_flops ();
    end

    if (LATE_READ == 0) begin : g_no_late
      wire [ADDR_W:0] ram_unused_late = {ram_late_ren, ram_late_raddr};
    end

    if (!USE_FLOPS) begin : g_held
      assign ram_held_rdata = ram_rdata;
    end

    if (USE_FLOPS) begin : g_flops

      // ----------------------------------------------------------------------
      // Flop array
      // ----------------------------------------------------------------------

      // A late read registers its address and reads the array in the next
      // cycle, after the write of its own cycle has landed, so it needs no
      // bypass. The data register takes that read one cycle later to hold it
      // over the cycles without a read.
      reg     [ WIDTH-1:0] ram_mem          [0:DEPTH-1];
      reg     [ WIDTH-1:0] ram_rdata_q;
      reg                  ram_late_q;
      reg     [ADDR_W-1:0] ram_late_raddr_q;
      integer              bit_idx;

      wire                 ram_late_go = (LATE_READ != 0) & ram_late_ren;
      wire    [ WIDTH-1:0] ram_late_rdata = ram_mem[ram_late_raddr_q];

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
        end else if (ram_late_q) begin
          ram_rdata_q <= ram_late_rdata;
        end
        ram_late_q <= ram_late_go;
        if (ram_late_go) begin
          ram_late_raddr_q <= ram_late_raddr;
        end
      end

      assign ram_rdata      = ram_late_q ? ram_late_rdata : ram_rdata_q;
      assign ram_held_rdata = ram_rdata_q;

    end else if (PACK_WHOLE) begin : g_whole

      // ----------------------------------------------------------------------
      // Whole-word register file
      // ----------------------------------------------------------------------

      wire [PACK_WORD_W-1:0] ram_word_raddr;
      wire [PACK_WORD_W-1:0] ram_word_waddr;
      wire [  PACK_BITS-1:0] ram_word_wdata;
      wire [  PACK_BITS-1:0] ram_word_wmask;
      wire [  PACK_BITS-1:0] ram_word_rdata;
      reg  [      WIDTH-1:0] ram_byp_mask_q;
      reg  [      WIDTH-1:0] ram_byp_data_q;

      // A row that does not fit fails elaboration on a missing module
      if (!WHOLE_FITS) begin : g_no_fit
        akb_ram_1r1w_whole_does_not_fit u_no_fit ();
      end

      if (ADDR_W < PACK_WORD_W) begin : g_addr_short
        assign ram_word_raddr = {{(PACK_WORD_W - ADDR_W) {1'b0}}, ram_raddr};
        assign ram_word_waddr = {{(PACK_WORD_W - ADDR_W) {1'b0}}, ram_waddr};
      end else begin : g_addr_full
        assign ram_word_raddr = ram_raddr;
        assign ram_word_waddr = ram_waddr;
      end

      if (WIDTH < PACK_BITS) begin : g_pad
        wire [PACK_BITS-WIDTH-1:0] ram_unused_rdata = ram_word_rdata[PACK_BITS-1:WIDTH];
        assign ram_word_wdata = {{(PACK_BITS - WIDTH) {1'b0}}, ram_wdata};
        assign ram_word_wmask = {{(PACK_BITS - WIDTH) {1'b0}}, ram_wmask};
      end else begin : g_no_pad
        assign ram_word_wdata = ram_wdata;
        assign ram_word_wmask = ram_wmask;
      end

      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (ram_ren),
          .wen_in   (ram_wen),
          .raddr_in (ram_word_raddr),
          .waddr_in (ram_word_waddr),
          .wdata_in (ram_word_wdata),
          .wmask_in (ram_word_wmask),
          .rdata_out(ram_word_rdata)
      );

      // Write bypass
      always @(posedge clk) begin
        if (ram_ren) begin
          ram_byp_mask_q <= ram_new_mask;
          ram_byp_data_q <= ram_wdata;
        end
      end

      assign ram_rdata = (ram_word_rdata[WIDTH-1:0] & ~ram_byp_mask_q) |
                         (ram_byp_data_q & ram_byp_mask_q);

    end else if (PACKED != 0) begin : g_packed

      // ----------------------------------------------------------------------
      // Packed register file
      // ----------------------------------------------------------------------

      wire [    PACK_ADDR_W-1:0] ram_pack_raddr;
      wire [    PACK_ADDR_W-1:0] ram_pack_waddr;
      wire [     PACK_LANES-1:0] ram_rlane_hit;
      wire [     PACK_LANES-1:0] ram_wlane_hit;
      wire [      PACK_BITS-1:0] ram_word_wdata;
      wire [      PACK_BITS-1:0] ram_word_wmask;
      wire [      PACK_BITS-1:0] ram_word_rdata;
      wire [      PACK_USED-1:0] ram_lane_rdata;
      wire [PACK_USED+WIDTH-1:0] ram_lane_or;
      wire [          WIDTH-1:0] ram_rdata_sel;
      reg  [     PACK_LANES-1:0] ram_rlane_q;
      reg  [          WIDTH-1:0] ram_byp_mask_q;
      reg  [          WIDTH-1:0] ram_byp_data_q;
      genvar lane;

      // A row that does not fit fails elaboration on a missing module
      if (!PACK_FITS) begin : g_no_fit
        akb_ram_1r1w_packed_does_not_fit u_no_fit ();
      end

      // Row address split into word and lane
      if (ADDR_W < PACK_ADDR_W) begin : g_addr_short
        assign ram_pack_raddr = {{(PACK_ADDR_W - ADDR_W) {1'b0}}, ram_raddr};
        assign ram_pack_waddr = {{(PACK_ADDR_W - ADDR_W) {1'b0}}, ram_waddr};
      end else begin : g_addr_full
        assign ram_pack_raddr = ram_raddr;
        assign ram_pack_waddr = ram_waddr;
      end

      // Lane placement, unused top bits never written
      for (lane = 0; lane < PACK_LANES; lane = lane + 1) begin : g_lane
        localparam [PACK_LANE_W-1:0] LANE_ID = lane;
        assign ram_rlane_hit[lane] = (ram_pack_raddr[PACK_LANE_W-1:0] == LANE_ID);
        assign ram_wlane_hit[lane] = (ram_pack_waddr[PACK_LANE_W-1:0] == LANE_ID);
        assign ram_word_wdata[lane*WIDTH+:WIDTH] = ram_wdata;
        assign ram_word_wmask[lane*WIDTH+:WIDTH] = ram_wmask & {WIDTH{ram_wlane_hit[lane]}};
        assign ram_lane_rdata[lane*WIDTH+:WIDTH] = ram_word_rdata[lane*WIDTH+:WIDTH] &
                                                   {WIDTH{ram_rlane_q[lane]}};
      end

      if (PACK_USED < PACK_BITS) begin : g_pad
        wire [PACK_BITS-PACK_USED-1:0] ram_unused_rdata = ram_word_rdata[PACK_BITS-1:PACK_USED];
        assign ram_word_wdata[PACK_BITS-1:PACK_USED] = {(PACK_BITS - PACK_USED) {1'b0}};
        assign ram_word_wmask[PACK_BITS-1:PACK_USED] = {(PACK_BITS - PACK_USED) {1'b0}};
      end

      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (ram_ren),
          .wen_in   (ram_wen),
          .raddr_in (ram_pack_raddr[PACK_ADDR_W-1:PACK_LANE_W]),
          .waddr_in (ram_pack_waddr[PACK_ADDR_W-1:PACK_LANE_W]),
          .wdata_in (ram_word_wdata),
          .wmask_in (ram_word_wmask),
          .rdata_out(ram_word_rdata)
      );

      // ----------------------------------------------------------------------
      // Lane select and write bypass
      // ----------------------------------------------------------------------

      // A same-row write is taken from the bypass copy, as in the tiled
      // mapping. A write to another lane of the word only leaves unknown
      // bits in lanes that the select drops.
      always @(posedge clk) begin
        if (ram_ren) begin
          ram_rlane_q    <= ram_rlane_hit;
          ram_byp_mask_q <= ram_new_mask;
          ram_byp_data_q <= ram_wdata;
        end
      end

      assign ram_lane_or[WIDTH-1:0] = {WIDTH{1'b0}};

      for (lane = 0; lane < PACK_LANES; lane = lane + 1) begin : g_lane_mux
        assign ram_lane_or[(lane+1)*WIDTH+:WIDTH] = ram_lane_or[lane*WIDTH+:WIDTH] |
                                                    ram_lane_rdata[lane*WIDTH+:WIDTH];
      end

      assign ram_rdata_sel = ram_lane_or[PACK_LANES*WIDTH+:WIDTH];
      assign ram_rdata = (ram_rdata_sel & ~ram_byp_mask_q) | (ram_byp_data_q & ram_byp_mask_q);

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
