rtl/akb_pipe.v
