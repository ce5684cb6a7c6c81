# =============================================================================
# akb_repair.sby
# Repair to the committed path on the history unit and return stack
# =============================================================================

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 10

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -f rtl/flist/akb_hist.f -f rtl/flist/akb_ras.f -f dv/formal/repair.f
prep -flatten -top akb_fv_repair_top
bmc: memory_map
bmc: opt -full
bmc: techmap
bmc: opt -fast
setundef -zero
opt_clean

[files]
rtl rtl
dv/formal dv/formal
