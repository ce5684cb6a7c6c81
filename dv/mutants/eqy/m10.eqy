# =============================================================================
# m10.eqy
# Equivalence of mutant M10 on akb_ftq_retire
# =============================================================================

[gold]
read_verilog -I rtl/include rtl/akb_ftq_retire.v
prep -top akb_ftq_retire

[gate]
read_verilog -I rtl/include build/mutants-eqy/M10/akb_ftq_retire.v
prep -top akb_ftq_retire

[strategy sat]
use sat
depth 10
