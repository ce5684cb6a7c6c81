rtl/akb_loop.v
