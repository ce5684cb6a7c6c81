// =============================================================================
// bfn.vlt
// Probe of the neural predictor read by the testbench
// =============================================================================

`verilator_config
public_flat_rd -module "akb_bfn" -var "bfn_neural_p1"
