// =============================================================================
// akb_probes.vlt
// Probe signals read by the harness
// =============================================================================
`verilator_config

public_flat_rd -module "akb_pipe"  -var "pipe_valid_p0"
public_flat_rd -module "akb_pipe"  -var "pipe_hart_p0"
public_flat_rd -module "akb_pipe"  -var "pipe_pc_p0"
public_flat_rd -module "akb_pipe"  -var "pipe_blank_p0"
public_flat_rd -module "akb_pipe"  -var "pipe_p1_override"
public_flat_rd -module "akb_pipe"  -var "pipe_p1_disc_b"
public_flat_rd -module "akb_pipe"  -var "pipe_p3_override"
public_flat_rd -module "akb_pipe"  -var "pipe_cmt_*"
public_flat_rd -module "akb_hist"  -var "hist_spec_q"
public_flat_rd -module "akb_hist"  -var "hist_final_q"
public_flat_rd -module "akb_hist"  -var "hist_rep_q"
public_flat_rd -module "akb_hist"  -var "hist_final_cnt_q"
public_flat_rd -module "akb_hist"  -var "hist_rep_cnt_q"
public_flat_rd -module "akb_ras"   -var "ras_ptr_q"
public_flat_rd -module "akb_ras"   -var "ras_stack_q"
public_flat_rd -module "akb_bfn"   -var "bfn_wread_p1"
public_flat_rd -module "akb_bfn"   -var "bfn_rd0_grant"
public_flat_rd -module "akb_bfn"   -var "bfn_rd1_grant"
public_flat_rd -module "akb_train" -var "trn_*"
public_flat_rd -module "akb_train" -var "btb_wr_ready"
public_flat_rd -module "akb_train" -var "ind_wr_ready"
public_flat_rd -module "akb_train" -var "ftq_bdisc_rd"
public_flat_rd -module "akb_train_build" -var "trn_valid_rt"
public_flat_rd -module "akb_train_build" -var "trn_hart_rt"
