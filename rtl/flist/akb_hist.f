rtl/akb_hist.v
