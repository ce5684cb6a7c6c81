// =============================================================================
// train.vlt
// Probe of the training unit read by the testbench
// =============================================================================

`verilator_config
public_flat_rd -module "akb_train" -var "trn_commit_valid"
