+incdir+rtl/include
-f rtl/flist/akb_ctl.f
rtl/chk/akb_ctl_chk.sv
rtl/chk/akb_ctl_bind.sv
dv/tb/ctl/akb_ctl_tb.sv
