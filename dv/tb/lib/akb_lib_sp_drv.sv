// =============================================================================
// akb_lib_sp_drv.sv
// Random traffic and reference for one single-port RAM
// =============================================================================

module akb_lib_sp_drv #(
    parameter int          DEPTH        = 256,
    parameter int          WIDTH        = 64,
    parameter int          ADDR_W       = 8,
    parameter bit          EXPECT_FLOPS = 1'b1,
    parameter logic [63:0] SEED         = 64'h1
) (
    input  logic clk,
    input  logic run,
    output int   checks,
    output int   errors
);

  logic              ram_en;
  logic              ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [ WIDTH-1:0] ram_wdata;
  logic [ WIDTH-1:0] ram_rdata;

  akb_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) dut (
      .clk      (clk),
      .ram_en   (ram_en),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
  );

  // --------------------------------------------------------------------------
  // Reference
  // --------------------------------------------------------------------------

  logic [WIDTH-1:0] ref_mem    [DEPTH];
  bit               ref_written[DEPTH];
  logic [WIDTH-1:0] ref_rdata;
  bit               ref_known;
  logic [     63:0] rng;
  int               hot_addr   [    4];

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

  initial begin
    rng       = SEED;
    ref_known = 1'b0;
    checks    = 0;
    errors    = 0;
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = '0;
    for (int row = 0; row < DEPTH; row++) begin
      ref_written[row] = 1'b0;
    end
    for (int slot = 0; slot < 4; slot++) begin
      rng            = step(rng);
      hot_addr[slot] = int'(rng[31:0] % DEPTH);
    end
    if (dut.USE_FLOPS != EXPECT_FLOPS) begin
      $display("FAIL %m: mapping is %s", dut.USE_FLOPS ? "flops" : "macros");
      errors = errors + 1;
    end
  end

  // Reference update at the clock edge
  always @(posedge clk) begin
    if (ram_en && ram_we) begin
      ref_mem[ram_addr]     <= ram_wdata;
      ref_written[ram_addr] <= 1'b1;
    end
    if (ram_en && !ram_we) begin
      ref_rdata <= ref_mem[ram_addr];
      ref_known <= ref_written[ram_addr];
    end
  end

  // --------------------------------------------------------------------------
  // Compare and drive
  // --------------------------------------------------------------------------

  always @(negedge clk) begin
    if (ref_known) begin
      checks <= checks + 1;
      if (ram_rdata !== ref_rdata) begin
        errors <= errors + 1;
        $display("FAIL %m: rdata %h, expected %h", ram_rdata, ref_rdata);
      end
    end

    rng      = step(rng);
    ram_en   = run && (rng[3:0] != 4'd0);
    ram_we   = rng[4] ^ rng[5] ^ rng[6];
    ram_addr = ADDR_W'(rng[9:8] == 2'd0 ? (int'(rng[40:32]) % DEPTH) : hot_addr[rng[11:10]]);
    if (rng[15:12] == 4'd0) begin
      hot_addr[rng[17:16]] = int'(rng[63:48]) % DEPTH;
    end
    ram_wdata = draw_word();
  end

endmodule
