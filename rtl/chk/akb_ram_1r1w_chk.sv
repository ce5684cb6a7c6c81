// =============================================================================
// akb_ram_1r1w_chk.sv
// Bound checker for the 1R1W RAM wrapper
// =============================================================================

module akb_ram_1r1w_chk #(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 64,
    parameter int ADDR_W = 8
) (
    input logic              clk,
    input logic              ram_ren,
    input logic [ADDR_W-1:0] ram_raddr,
    input logic [ WIDTH-1:0] ram_rdata,
    input logic              ram_wen,
    input logic [ADDR_W-1:0] ram_waddr,
    input logic [ WIDTH-1:0] ram_wdata,
    input logic [ WIDTH-1:0] ram_wmask
);

  default clocking chk_cb @(posedge clk);
  endclocking

  logic chk_raddr_ok;
  logic chk_waddr_ok;

  assign chk_raddr_ok = (32'(ram_raddr) < DEPTH);
  assign chk_waddr_ok = (32'(ram_waddr) < DEPTH);

  // --------------------------------------------------------------------------
  // Port rules
  // --------------------------------------------------------------------------

  ap_ren_known :
  assert property (!$isunknown(ram_ren))
  else $error("ram_ren unknown");

  ap_wen_known :
  assert property (!$isunknown(ram_wen))
  else $error("ram_wen unknown");

  ap_raddr_known :
  assert property (ram_ren |-> !$isunknown(ram_raddr))
  else $error("ram_raddr unknown while reading");

  ap_waddr_known :
  assert property (ram_wen |-> !$isunknown(ram_waddr))
  else $error("ram_waddr unknown while writing");

  ap_wmask_known :
  assert property (ram_wen |-> !$isunknown(ram_wmask))
  else $error("ram_wmask unknown while writing");

  ap_raddr_range :
  assert property (ram_ren |-> chk_raddr_ok)
  else $error("ram_raddr %0d past depth %0d", ram_raddr, DEPTH);

  ap_waddr_range :
  assert property (ram_wen |-> chk_waddr_ok)
  else $error("ram_waddr %0d past depth %0d", ram_waddr, DEPTH);

  ap_hold :
  assert property (!ram_ren |=> $stable(ram_rdata))
  else $error("ram_rdata changed without a read");

  // --------------------------------------------------------------------------
  // Shadow contents
  // --------------------------------------------------------------------------

  logic [WIDTH-1:0] chk_shadow   [DEPTH];
  logic [WIDTH-1:0] chk_written  [DEPTH];
  logic             chk_rd_q;
  logic [WIDTH-1:0] chk_known_q;
  logic [WIDTH-1:0] chk_expect_q;
  logic [WIDTH-1:0] chk_new_mask;

  initial begin
    for (int row = 0; row < DEPTH; row++) begin
      chk_written[row] = '0;
    end
    chk_rd_q = 1'b0;
  end

  // Bits written in the read cycle are expected to read back new
  assign chk_new_mask = (ram_wen && (ram_waddr == ram_raddr)) ? ram_wmask : '0;

  always @(posedge clk) begin
    chk_rd_q <= ram_ren && chk_raddr_ok;
    if (ram_ren && chk_raddr_ok) begin
      chk_known_q  <= chk_written[ram_raddr] | chk_new_mask;
      chk_expect_q <= (chk_shadow[ram_raddr] & ~chk_new_mask) | (ram_wdata & chk_new_mask);
    end
    if (ram_wen && chk_waddr_ok) begin
      chk_shadow[ram_waddr]  <= (chk_shadow[ram_waddr] & ~ram_wmask) | (ram_wdata & ram_wmask);
      chk_written[ram_waddr] <= chk_written[ram_waddr] | ram_wmask;
    end
  end

  ap_read_data :
  assert property (chk_rd_q |-> ((ram_rdata & chk_known_q) === (chk_expect_q & chk_known_q)))
  else $error("ram_rdata %h, last written %h, mask %h", ram_rdata, chk_expect_q, chk_known_q);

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
