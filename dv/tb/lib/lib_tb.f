-f rtl/akb_macros.f
rtl/lib/akb_ram_sp.v
rtl/lib/akb_ram_1r1w.v
rtl/lib/akb_rst_sync.v
rtl/lib/akb_clkgate.v
-f rtl/akb_chk.f
dv/tb/lib/akb_lib_sp_drv.sv
dv/tb/lib/akb_lib_1r1w_drv.sv
dv/tb/lib/akb_lib_tb.sv
