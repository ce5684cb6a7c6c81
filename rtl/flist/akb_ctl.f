rtl/akb_ctl_apb.v
rtl/akb_ctl.v
