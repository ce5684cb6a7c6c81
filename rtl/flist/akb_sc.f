rtl/akb_sc_table.v
rtl/akb_sc.v
