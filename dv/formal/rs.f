-I rtl/include
-I dv/formal
-G FTQ_DEPTH=4
-G RS_DEPTH=4
-G SNAP_INTERVAL=2
-Werror=port-width-trunc
-Werror=port-width-expand
--top akb_fv_rs_top
dv/formal/akb_fv_hist_env.sv
dv/formal/akb_fv_rs_prop.sv
dv/formal/akb_fv_rs_top.sv
