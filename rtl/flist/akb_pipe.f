rtl/akb_pipe.v
rtl/akb_pipe_select.v
rtl/akb_pipe_p1.v
rtl/akb_pipe_check.v
rtl/akb_pipe_p2.v
rtl/akb_pipe_p3.v
rtl/akb_pipe_park.v
