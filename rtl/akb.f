+incdir+rtl/include
rtl/lib/akb_ram_sp.v
rtl/lib/akb_ram_1r1w.v
rtl/lib/akb_clkgate.v
rtl/lib/akb_rst_sync.v
-f rtl/flist/akb_ctl.f
-f rtl/flist/akb_pipe.f
-f rtl/flist/akb_l0.f
-f rtl/flist/akb_btb.f
-f rtl/flist/akb_ind.f
-f rtl/flist/akb_ras.f
-f rtl/flist/akb_bfn.f
-f rtl/flist/akb_sc.f
-f rtl/flist/akb_loop.f
-f rtl/flist/akb_hist.f
-f rtl/flist/akb_ftq.f
-f rtl/flist/akb_train.f
rtl/akb_top.v
