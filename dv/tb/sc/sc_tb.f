+incdir+rtl/include
rtl/lib/akb_ram_1r1w.v
-f rtl/flist/akb_sc.f
rtl/chk/akb_sc_chk.sv
rtl/chk/akb_sc_bind.sv
rtl/chk/akb_ram_1r1w_chk.sv
rtl/chk/akb_ram_sp_chk.sv
rtl/chk/akb_rst_sync_chk.sv
rtl/chk/akb_lib_bind.sv
dv/tb/sc/akb_sc_tb.sv
