rtl/chk/akb_ram_sp_chk.sv
rtl/chk/akb_ram_1r1w_chk.sv
rtl/chk/akb_rst_sync_chk.sv
rtl/chk/akb_lib_bind.sv
rtl/chk/akb_pipe_chk.sv
rtl/chk/akb_pipe_bind.sv
rtl/chk/akb_l0_chk.sv
rtl/chk/akb_l0_bind.sv
rtl/chk/akb_btb_chk.sv
rtl/chk/akb_btb_bind.sv
rtl/chk/akb_bfn_chk.sv
rtl/chk/akb_bfn_bind.sv
rtl/chk/akb_sc_chk.sv
rtl/chk/akb_sc_bind.sv
rtl/chk/akb_loop_chk.sv
rtl/chk/akb_loop_bind.sv
rtl/chk/akb_ind_chk.sv
rtl/chk/akb_ind_bind.sv
rtl/chk/akb_ras_chk.sv
rtl/chk/akb_ras_bind.sv
rtl/chk/akb_train_chk.sv
rtl/chk/akb_train_bind.sv
rtl/chk/akb_hist_chk.sv
rtl/chk/akb_hist_bind.sv
rtl/chk/akb_ftq_chk.sv
rtl/chk/akb_ftq_bind.sv
rtl/chk/akb_ctl_chk.sv
rtl/chk/akb_ctl_bind.sv
rtl/chk/akb_top_chk.sv
rtl/chk/akb_top_bind.sv
