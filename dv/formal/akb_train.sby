# =============================================================================
# akb_train.sby
# Train once and in order on the FTQ and training unit
# =============================================================================

[tasks]
bmc
bmc_no_flush
cover

[options]
bmc: mode bmc
bmc: depth 20
bmc_no_flush: mode bmc
bmc_no_flush: depth 20
cover: mode cover
cover: depth 16

[engines]
bmc: abc bmc3
bmc_no_flush: abc bmc3
cover: smtbmc yices

[script]
bmc: read_slang -f rtl/flist/akb_ftq.f -f rtl/flist/akb_train.f -f dv/formal/train.f
bmc_no_flush: read_slang -G RT_NO_FLUSH=1 -f rtl/flist/akb_ftq.f -f rtl/flist/akb_train.f -f dv/formal/train.f
cover: read_slang -f rtl/flist/akb_ftq.f -f rtl/flist/akb_train.f -f dv/formal/train.f
prep -flatten -top akb_fv_train_top
bmc: memory_map
bmc: opt -full
bmc: techmap
bmc: opt -fast
bmc_no_flush: memory_map
bmc_no_flush: opt -full
bmc_no_flush: techmap
bmc_no_flush: opt -fast
setundef -zero
opt_clean

[files]
rtl rtl
dv/formal dv/formal
