# ==============================================================================
# akb_repair.sby
# Committed-path repair of the histories and return stack
# ==============================================================================

[tasks]
hist
hist_count
ras
replica
cover

[options]
~cover: mode bmc
hist: depth 10
hist_count: depth 14
ras: depth 12
replica: depth 12
cover: mode cover
cover: depth 10

[engines]
~cover: abc dc2; bmc3
cover: btor btormc

[script]
hist: read_slang -G CHECK_MASK=1 -f rtl/flist/akb_hist.f -f rtl/flist/akb_ras.f -f dv/formal/repair.f
ras: read_slang -G CHECK_MASK=2 -f rtl/flist/akb_hist.f -f rtl/flist/akb_ras.f -f dv/formal/repair.f
replica: read_slang -G CHECK_MASK=4 -f rtl/flist/akb_hist.f -f rtl/flist/akb_ras.f -f dv/formal/repair.f
hist_count: read_slang -G CHECK_MASK=8 -f rtl/flist/akb_hist.f -f rtl/flist/akb_ras.f -f dv/formal/repair.f
cover: read_slang -f rtl/flist/akb_hist.f -f rtl/flist/akb_ras.f -f dv/formal/repair.f
prep -flatten -top akb_fv_repair_top
peepopt
~cover: memory_map
~cover: opt -full
~cover: techmap
~cover: opt -fast
setundef -zero
opt_clean

[files]
rtl rtl
dv/formal dv/formal
