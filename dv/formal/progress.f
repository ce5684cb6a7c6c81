-I rtl/include
-I dv/formal
-G RS_DEPTH=4
-G SNAP_INTERVAL=8
-Werror=port-width-trunc
-Werror=port-width-expand
--top akb_fv_progress_top
rtl/akb_pipe_select.v
-f rtl/flist/akb_hist.f
dv/formal/akb_fv_progress_top.sv
