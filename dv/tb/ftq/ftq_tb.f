+incdir+rtl/include
-f rtl/flist/akb_ftq.f
rtl/chk/akb_ftq_chk.sv
rtl/chk/akb_ftq_bind.sv
dv/tb/ftq/akb_ftq_tb.sv
