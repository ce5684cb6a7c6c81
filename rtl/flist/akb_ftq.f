rtl/akb_ftq.v
