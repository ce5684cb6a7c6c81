rtl/akb_l0.v
