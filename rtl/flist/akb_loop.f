rtl/akb_loop_rule.v
rtl/akb_loop.v
