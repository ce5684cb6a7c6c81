rtl/akb_onehot_mux.v
rtl/akb_loop_rule.v
rtl/akb_loop_table.v
rtl/akb_loop_look.v
rtl/akb_loop_train.v
rtl/akb_loop.v
