-I rtl/include
-I dv/formal
-G RS_DEPTH=4
-G SNAP_INTERVAL=8
--top akb_fv_progress_top
rtl/akb_pipe_select.v
rtl/akb_hist_update.v
rtl/akb_hist_loop.v
rtl/akb_hist_replay.v
dv/formal/akb_fv_progress_top.sv
