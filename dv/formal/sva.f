+incdir+rtl/include
+incdir+dv/formal
-f rtl/flist/akb_hist.f
-f rtl/flist/akb_ras.f
-f rtl/flist/akb_ftq.f
-f rtl/flist/akb_train.f
dv/formal/akb_fv_hist_env.sv
dv/formal/akb_fv_repair_prop.sv
dv/formal/akb_fv_repair_top.sv
dv/formal/akb_fv_train_prop.sv
dv/formal/akb_fv_train_top.sv
rtl/akb_pipe_select.v
dv/formal/akb_fv_progress_top.sv
dv/formal/akb_formal_sva.sv
dv/formal/akb_formal_sva_bind.sv
dv/formal/akb_fv_sva_tb.sv
