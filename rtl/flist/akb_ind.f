rtl/akb_ind.v
