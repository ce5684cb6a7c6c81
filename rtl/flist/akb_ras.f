rtl/akb_ras.v
