+incdir+rtl/include
-f rtl/akb_macros.f
-f rtl/akb.f
dv/tb/reset/akb_reset_tb.sv
