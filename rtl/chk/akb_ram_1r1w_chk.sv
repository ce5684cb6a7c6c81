// =============================================================================
// akb_ram_1r1w_chk.sv
// Bound checker for the 1R1W RAM wrapper
// =============================================================================

module akb_ram_1r1w_chk #(
    parameter int DEPTH     = 256,
    parameter int WIDTH     = 64,
    parameter int ADDR_W    = 8,
    parameter int LATE_READ = 0
) (
    input logic              clk,
    input logic              ram_ren,
    input logic [ADDR_W-1:0] ram_raddr,
    input logic              ram_late_ren,
    input logic [ADDR_W-1:0] ram_late_raddr,
    input logic [ WIDTH-1:0] ram_rdata,
    input logic [ WIDTH-1:0] ram_held_rdata,
    input logic              ram_wen,
    input logic [ADDR_W-1:0] ram_waddr,
    input logic [ WIDTH-1:0] ram_wdata,
    input logic [ WIDTH-1:0] ram_wmask
);

  default clocking chk_cb @(posedge clk);
  endclocking

  logic              chk_raddr_ok;
  logic              chk_waddr_ok;
  logic              chk_read;
  logic [ADDR_W-1:0] chk_read_addr;

  // One read of either kind per cycle
  assign chk_read      = ram_ren || ram_late_ren;
  assign chk_read_addr = ram_late_ren ? ram_late_raddr : ram_raddr;
  assign chk_raddr_ok  = (32'(chk_read_addr) < DEPTH);
  assign chk_waddr_ok  = (32'(ram_waddr) < DEPTH);

  // --------------------------------------------------------------------------
  // Port rules
  // --------------------------------------------------------------------------

  ap_ren_known :
  assert property (!$isunknown(ram_ren))
  else $error("ram_ren unknown");

  ap_late_ren_known :
  assert property (!$isunknown(ram_late_ren))
  else $error("ram_late_ren unknown");

  if (LATE_READ == 0) begin : g_no_late
    ap_late_off :
    assert property (!ram_late_ren)
    else $error("late read without LATE_READ");
  end

  ap_late_alone :
  assert property (!(ram_ren && ram_late_ren))
  else $error("late and early read in one cycle");

  ap_wen_known :
  assert property (!$isunknown(ram_wen))
  else $error("ram_wen unknown");

  ap_raddr_known :
  assert property (ram_ren |-> !$isunknown(ram_raddr))
  else $error("ram_raddr unknown while reading");

  ap_late_raddr_known :
  assert property (ram_late_ren |-> !$isunknown(ram_late_raddr))
  else $error("ram_late_raddr unknown while reading");

  ap_waddr_known :
  assert property (ram_wen |-> !$isunknown(ram_waddr))
  else $error("ram_waddr unknown while writing");

  ap_wmask_known :
  assert property (ram_wen |-> !$isunknown(ram_wmask))
  else $error("ram_wmask unknown while writing");

  ap_raddr_range :
  assert property (chk_read |-> chk_raddr_ok)
  else $error("read address %0d past depth %0d", chk_read_addr, DEPTH);

  ap_waddr_range :
  assert property (ram_wen |-> chk_waddr_ok)
  else $error("ram_waddr %0d past depth %0d", ram_waddr, DEPTH);

  ap_hold :
  assert property (!chk_read |=> $stable(ram_rdata))
  else $error("ram_rdata changed without a read");

  // --------------------------------------------------------------------------
  // Shadow contents
  // --------------------------------------------------------------------------

  logic [WIDTH-1:0] chk_shadow   [DEPTH];
  logic [WIDTH-1:0] chk_written  [DEPTH];
  logic             chk_rd_q;
  logic             chk_late_q;
  logic [WIDTH-1:0] chk_known_q;
  logic [WIDTH-1:0] chk_expect_q;
  logic [WIDTH-1:0] chk_new_mask;

  initial begin
    for (int row = 0; row < DEPTH; row++) begin
      chk_written[row] = '0;
    end
    chk_rd_q   = 1'b0;
    // Set at the start so that the first cycle, in which the late read flag
    // of the wrapper is not yet defined, is not compared
    chk_late_q = 1'b1;
  end

  // Bits written in the read cycle are expected to read back new
  assign chk_new_mask = (ram_wen && (ram_waddr == chk_read_addr)) ? ram_wmask : '0;

  always @(posedge clk) begin
    chk_rd_q   <= chk_read && chk_raddr_ok;
    chk_late_q <= ram_late_ren;
    if (chk_read && chk_raddr_ok) begin
      chk_known_q  <= chk_written[chk_read_addr] | chk_new_mask;
      chk_expect_q <= (chk_shadow[chk_read_addr] & ~chk_new_mask) | (ram_wdata & chk_new_mask);
    end
    if (ram_wen && chk_waddr_ok) begin
      chk_shadow[ram_waddr]  <= (chk_shadow[ram_waddr] & ~ram_wmask) | (ram_wdata & ram_wmask);
      chk_written[ram_waddr] <= chk_written[ram_waddr] | ram_wmask;
    end
  end

  ap_read_data :
  assert property (chk_rd_q |-> ((ram_rdata & chk_known_q) === (chk_expect_q & chk_known_q)))
  else $error("ram_rdata %h, last written %h, mask %h", ram_rdata, chk_expect_q, chk_known_q);

  // The data register follows a late read one cycle behind the read data
  ap_held_data :
  assert property (!chk_late_q |-> ram_held_rdata === ram_rdata)
  else $error("ram_held_rdata %h, ram_rdata %h", ram_held_rdata, ram_rdata);

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------

  cp_read :
  cover property (ram_ren);

  cp_write :
  cover property (ram_wen);

  cp_partial_write :
  cover property (ram_wen && (ram_wmask != '0) && (~ram_wmask != '0));

  cp_read_during_write :
  cover property (ram_ren && ram_wen && (ram_raddr == ram_waddr));

endmodule
