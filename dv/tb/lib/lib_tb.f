-f rtl/akb_macros.f
rtl/lib/akb_ram_sp.v
rtl/lib/akb_ram_1r1w.v
rtl/lib/akb_rst_sync.v
rtl/lib/akb_clkgate.v
rtl/chk/akb_ram_sp_chk.sv
rtl/chk/akb_ram_1r1w_chk.sv
rtl/chk/akb_rst_sync_chk.sv
rtl/chk/akb_lib_bind.sv
dv/tb/lib/akb_lib_sp_drv.sv
dv/tb/lib/akb_lib_1r1w_drv.sv
dv/tb/lib/akb_lib_tb.sv
