rtl/akb_ctl.v
