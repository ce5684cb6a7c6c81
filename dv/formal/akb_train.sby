# ==============================================================================
# akb_train.sby
# FTQ entries train once and in order
# ==============================================================================

[tasks]
retire
jobs
cover

[options]
retire: mode prove
retire: timeout 2400
jobs: mode bmc
jobs: depth 18
cover: mode cover
cover: depth 14

[engines]
retire: abc pdr
jobs: abc dc2; bmc3
cover: btor btormc

[script]
retire: read_slang -G CHECK_JOBS=0 -f rtl/flist/akb_ftq.f -f rtl/flist/akb_train.f -f dv/formal/train.f
jobs: read_slang -G CHECK_RETIRE=0 -f rtl/flist/akb_ftq.f -f rtl/flist/akb_train.f -f dv/formal/train.f
cover: read_slang -f rtl/flist/akb_ftq.f -f rtl/flist/akb_train.f -f dv/formal/train.f
prep -flatten -top akb_fv_train_top
jobs: peepopt
~cover: memory_map
~cover: opt -full
~cover: techmap
~cover: opt -fast
setundef -zero
opt_clean

[files]
rtl rtl
dv/formal dv/formal
