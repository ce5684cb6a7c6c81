-I rtl/include
-I dv/formal
-G FTQ_DEPTH=4
-G RS_DEPTH=4
-G SNAP_INTERVAL=2
-G RAS_DEPTH=4
-Werror=port-width-trunc
-Werror=port-width-expand
--top akb_fv_repair_top
dv/formal/akb_fv_hist_env.sv
dv/formal/akb_fv_repair_prop.sv
dv/formal/akb_fv_repair_top.sv
