// =============================================================================
// hist.vlt
// State registers the testbench reads by name
// =============================================================================

`verilator_config

public_flat_rw -module "akb_hist" -var "hist_spec_q"
public_flat_rw -module "akb_hist" -var "hist_final_q"
public_flat_rw -module "akb_hist" -var "hist_rep_q"
public_flat_rw -module "akb_hist" -var "hist_final_cnt_q"
public_flat_rw -module "akb_hist" -var "hist_rep_cnt_q"
