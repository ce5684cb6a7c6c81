// =============================================================================
// akb_lib_1r1w_drv.sv
// Random traffic and reference for one 1R1W RAM
// =============================================================================

module akb_lib_1r1w_drv #(
    parameter int          DEPTH        = 256,
    parameter int          WIDTH        = 64,
    parameter int          ADDR_W       = 8,
    parameter bit          EXPECT_FLOPS = 1'b1,
    parameter bit          PACKED       = 1'b0,
    parameter int          LATE_READ    = 0,
    parameter logic [63:0] SEED         = 64'h1
) (
    input  logic clk,
    input  logic run,
    output int   checks,
    output int   collisions,
    output int   neighbours,
    output int   lane_min,
    output int   errors
);

  // Rows per word of the packed register file, one for the other mappings
  localparam int LANES = !PACKED ? 1 : (WIDTH <= 16) ? 4 : (WIDTH <= 32) ? 2 : 1;

  logic              ram_ren;
  logic [ADDR_W-1:0] ram_raddr;
  logic              ram_late_ren;
  logic [ WIDTH-1:0] ram_rdata;
  logic [ WIDTH-1:0] ram_held_rdata;
  logic              ram_wen;
  logic [ADDR_W-1:0] ram_waddr;
  logic [ WIDTH-1:0] ram_wdata;
  logic [ WIDTH-1:0] ram_wmask;

  akb_ram_1r1w #(
      .DEPTH    (DEPTH),
      .WIDTH    (WIDTH),
      .ADDR_W   (ADDR_W),
      .PACKED   (PACKED),
      .LATE_READ(LATE_READ)
  ) dut (
      .clk           (clk),
      .ram_ren       (ram_ren),
      .ram_raddr     (ram_raddr),
      .ram_late_ren  (ram_late_ren),
      .ram_late_raddr(ram_raddr),
      .ram_rdata     (ram_rdata),
      .ram_held_rdata(ram_held_rdata),
      .ram_wen       (ram_wen),
      .ram_waddr     (ram_waddr),
      .ram_wdata     (ram_wdata),
      .ram_wmask     (ram_wmask)
  );

  // --------------------------------------------------------------------------
  // Reference
  // --------------------------------------------------------------------------

  logic [WIDTH-1:0] ref_mem    [DEPTH];
  logic [WIDTH-1:0] ref_written[DEPTH];
  logic [WIDTH-1:0] ref_rdata;
  logic [WIDTH-1:0] ref_known;
  logic [     63:0] rng;
  int               hot_addr   [    4];
  int               lane_checks[LANES];
  int               lane_q;
  logic             late_q;

  function automatic logic [63:0] step(input logic [63:0] state);
    logic [63:0] next;
    next = state ^ (state << 13);
    next = next ^ (next >> 7);
    next = next ^ (next << 17);
    return next;
  endfunction

  function automatic logic [WIDTH-1:0] draw_word();
    logic [WIDTH-1:0] word;
    for (int part = 0; part < WIDTH; part += 32) begin
      rng  = step(rng);
      word = (word << 32) | WIDTH'(rng[31:0]);
    end
    return word;
  endfunction

  // Hot rows of a packed RAM spread over the lanes of their word, so that
  // lane writes meet reads of the other lanes
  function automatic int draw_addr();
    int row;
    rng = step(rng);
    if (rng[15:12] == 4'd0) begin
      hot_addr[rng[17:16]] = int'(rng[63:48]) % DEPTH;
    end
    if (rng[9:8] == 2'd0) begin
      return int'(rng[40:32]) % DEPTH;
    end
    row = hot_addr[rng[11:10]];
    if (LANES > 1 && rng[47] == 1'b1) begin
      row = row - (row % LANES) + int'(rng[45:44]) % LANES;
    end
    return (row < DEPTH) ? row : hot_addr[rng[11:10]];
  endfunction

  initial begin
    rng          = SEED;
    ref_known    = '0;
    checks       = 0;
    collisions   = 0;
    neighbours   = 0;
    lane_min     = 0;
    errors       = 0;
    lane_q       = 0;
    ram_ren      = 1'b0;
    ram_late_ren = 1'b0;
    late_q       = 1'b0;
    ram_wen      = 1'b0;
    ram_raddr    = '0;
    ram_waddr    = '0;
    ram_wdata    = '0;
    ram_wmask    = '0;
    for (int row = 0; row < DEPTH; row++) begin
      ref_written[row] = '0;
    end
    for (int slot = 0; slot < 4; slot++) begin
      rng            = step(rng);
      hot_addr[slot] = int'(rng[31:0] % DEPTH);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      lane_checks[lane] = 0;
    end
    if (dut.USE_FLOPS != EXPECT_FLOPS) begin
      $display("FAIL %m: mapping is %s", dut.USE_FLOPS ? "flops" : "macros");
      errors = errors + 1;
    end
    if (PACKED && dut.PACK_LANES != LANES) begin
      $display("FAIL %m: %0d lanes per word, expected %0d", dut.PACK_LANES, LANES);
      errors = errors + 1;
    end
  end

  // Reference update at the clock edge, new data winning a same-row read
  always @(posedge clk) begin
    logic [WIDTH-1:0] new_mask;
    new_mask = (ram_wen && (ram_waddr == ram_raddr)) ? ram_wmask : '0;
    if (ram_wen) begin
      ref_mem[ram_waddr]     <= (ref_mem[ram_waddr] & ~ram_wmask) | (ram_wdata & ram_wmask);
      ref_written[ram_waddr] <= ref_written[ram_waddr] | ram_wmask;
    end
    late_q <= ram_late_ren;
    if (ram_ren || ram_late_ren) begin
      ref_rdata <= (ref_mem[ram_raddr] & ~new_mask) | (ram_wdata & new_mask);
      ref_known <= ref_written[ram_raddr] | new_mask;
      lane_q    <= int'(ram_raddr) % LANES;
      if (new_mask != '0) begin
        collisions <= collisions + 1;
      end
      if (ram_wen && (ram_waddr != ram_raddr) &&
          (int'(ram_waddr) / LANES == int'(ram_raddr) / LANES)) begin
        neighbours <= neighbours + 1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Compare and drive
  // --------------------------------------------------------------------------

  always @(negedge clk) begin
    if (ref_known != '0) begin
      checks <= checks + 1;
      lane_checks[lane_q] = lane_checks[lane_q] + 1;
      if ((ram_rdata & ref_known) !== (ref_rdata & ref_known)) begin
        errors <= errors + 1;
        $display("FAIL %m: rdata %h, expected %h under %h", ram_rdata, ref_rdata, ref_known);
      end

      // The data register takes a late read one cycle after the read data
      if (!late_q && ((ram_held_rdata & ref_known) !== (ref_rdata & ref_known))) begin
        errors <= errors + 1;
        $display("FAIL %m: held rdata %h, expected %h under %h", ram_held_rdata, ref_rdata,
                 ref_known);
      end
    end
    lane_min = lane_checks[0];
    for (int lane = 1; lane < LANES; lane++) begin
      lane_min = (lane_checks[lane] < lane_min) ? lane_checks[lane] : lane_min;
    end

    rng          = step(rng);
    ram_ren      = run && (rng[2:0] != 3'd0);
    ram_late_ren = (LATE_READ != 0) && ram_ren && rng[58];
    ram_ren      = ram_ren && !ram_late_ren;
    ram_wen      = run && (rng[5:3] != 3'd0);
    ram_raddr    = ADDR_W'(draw_addr());
    ram_waddr    = (rng[63:61] == 3'd0) ? ram_raddr : ADDR_W'(draw_addr());
    ram_wdata    = draw_word();
    case (rng[60:59])
      2'd0:    ram_wmask = '1;
      2'd1:    ram_wmask = draw_word() & draw_word();
      default: ram_wmask = draw_word();
    endcase
  end

endmodule
