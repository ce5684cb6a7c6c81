rtl/akb_bfn_csa.v
rtl/akb_bfn_tables.v
rtl/akb_bfn_select.v
rtl/akb_bfn.v
