rtl/chk/akb_ram_sp_chk.sv
rtl/chk/akb_ram_1r1w_chk.sv
rtl/chk/akb_rst_sync_chk.sv
rtl/chk/akb_lib_bind.sv
