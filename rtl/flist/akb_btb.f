rtl/akb_btb.v
