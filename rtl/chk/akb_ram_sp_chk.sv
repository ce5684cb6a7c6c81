// =============================================================================
// akb_ram_sp_chk.sv
// Bound checker for the single-port RAM wrapper
// =============================================================================

module akb_ram_sp_chk #(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 64,
    parameter int ADDR_W = 8
) (
    input logic              clk,
    input logic              ram_en,
    input logic              ram_we,
    input logic [ADDR_W-1:0] ram_addr,
    input logic [ WIDTH-1:0] ram_wdata,
    input logic [ WIDTH-1:0] ram_rdata
);

  default clocking chk_cb @(posedge clk);
  endclocking

  logic chk_addr_ok;

  assign chk_addr_ok = (32'(ram_addr) < DEPTH);

  // --------------------------------------------------------------------------
  // Port rules
  // --------------------------------------------------------------------------

  // A read and a write cannot share a cycle when ram_we is known, because
  // ram_we alone chooses between them.
  ap_en_known :
  assert property (!$isunknown(ram_en))
  else $error("ram_en unknown");

  ap_we_known :
  assert property (ram_en |-> !$isunknown(ram_we))
  else $error("ram_we unknown while enabled");

  ap_addr_known :
  assert property (ram_en |-> !$isunknown(ram_addr))
  else $error("ram_addr unknown while enabled");

  ap_addr_range :
  assert property (ram_en |-> chk_addr_ok)
  else $error("ram_addr %0d past depth %0d", ram_addr, DEPTH);

  ap_hold :
  assert property (!(ram_en && !ram_we) |=> $stable(ram_rdata))
  else $error("ram_rdata changed without a read");

  // --------------------------------------------------------------------------
  // Shadow contents
  // --------------------------------------------------------------------------

  logic [WIDTH-1:0] chk_shadow   [DEPTH];
  logic [DEPTH-1:0] chk_written;
  logic             chk_rd_q;
  logic             chk_known_q;
  logic [WIDTH-1:0] chk_expect_q;

  initial begin
    chk_written = '0;
    chk_rd_q    = 1'b0;
  end

  always @(posedge clk) begin
    chk_rd_q <= ram_en && !ram_we && chk_addr_ok;
    if (ram_en && !ram_we && chk_addr_ok) begin
      chk_known_q  <= chk_written[ram_addr];
      chk_expect_q <= chk_shadow[ram_addr];
    end
    if (ram_en && ram_we && chk_addr_ok) begin
      chk_shadow[ram_addr]  <= ram_wdata;
      chk_written[ram_addr] <= 1'b1;
    end
  end

  ap_read_data :
  assert property (chk_rd_q && chk_known_q |-> (ram_rdata === chk_expect_q))
  else $error("ram_rdata %h, last written %h", ram_rdata, chk_expect_q);

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------

  cp_read :
  cover property (ram_en && !ram_we);

  cp_write :
  cover property (ram_en && ram_we);

  cp_read_after_write :
  cover property ((ram_en && ram_we) ##1 (ram_en && !ram_we && (ram_addr == $past(ram_addr))));

endmodule
