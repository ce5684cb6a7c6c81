-I rtl/include
-I dv/formal
-G FTQ_DEPTH=4
-G RS_DEPTH=4
-Werror=port-width-trunc
-Werror=port-width-expand
--top akb_fv_train_top
dv/formal/akb_fv_train_prop.sv
dv/formal/akb_fv_train_top.sv
