// =============================================================================
// akb_lib_bind.sv
// Binds checkers into the RAM and reset wrappers
// =============================================================================

bind akb_ram_sp akb_ram_sp_chk #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_akb_ram_sp_chk (
    .clk      (clk),
    .ram_en   (ram_en),
    .ram_we   (ram_we),
    .ram_addr (ram_addr),
    .ram_wdata(ram_wdata),
    .ram_rdata(ram_rdata)
);

bind akb_ram_1r1w akb_ram_1r1w_chk #(
    .DEPTH    (DEPTH),
    .WIDTH    (WIDTH),
    .ADDR_W   (ADDR_W),
    .LATE_READ(LATE_READ)
) u_akb_ram_1r1w_chk (
    .clk           (clk),
    .ram_ren       (ram_ren),
    .ram_raddr     (ram_raddr),
    .ram_late_ren  (ram_late_ren),
    .ram_late_raddr(ram_late_raddr),
    .ram_rdata     (ram_rdata),
    .ram_held_rdata(ram_held_rdata),
    .ram_wen       (ram_wen),
    .ram_waddr     (ram_waddr),
    .ram_wdata     (ram_wdata),
    .ram_wmask     (ram_wmask)
);

bind akb_rst_sync akb_rst_sync_chk u_akb_rst_sync_chk (
    .clk        (clk),
    .rst_async_n(rst_async_n),
    .rst_sync_n (rst_sync_n)
);
