rtl/akb_bfn.v
