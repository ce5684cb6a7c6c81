# ==============================================================================
# akb_rs.sby
# Recency stack order on the history unit
# ==============================================================================

[tasks]
prefix
order_rep
order_final_spec
unique_rep
unique_final
unique_spec
update

[options]
prefix: mode prove
prefix: timeout 900
order_rep: mode prove
order_rep: timeout 3600
order_final_spec: mode bmc
order_final_spec: depth 10
unique_rep: mode bmc
unique_rep: depth 20
unique_final: mode bmc
unique_final: depth 7
unique_spec: mode bmc
unique_spec: depth 5
update: mode prove
update: depth 1
update: timeout 900

[engines]
prefix: abc pdr
order_rep: abc dc2; pdr
order_final_spec: abc scorr; dc2; bmc3
unique_rep: abc scorr; dc2; bmc3
unique_final: abc scorr; dc2; bmc3
unique_spec: abc bmc3
update: abc pdr

[script]
prefix: read_slang -G COPY_MASK=7 -G KIND_MASK=1 -f rtl/flist/akb_hist.f -f dv/formal/rs.f
order_rep: read_slang -G COPY_MASK=1 -G KIND_MASK=4 -f rtl/flist/akb_hist.f -f dv/formal/rs.f
order_final_spec: read_slang -G COPY_MASK=6 -G KIND_MASK=4 -f rtl/flist/akb_hist.f -f dv/formal/rs.f
unique_rep: read_slang -G COPY_MASK=1 -G KIND_MASK=2 -f rtl/flist/akb_hist.f -f dv/formal/rs.f
unique_final: read_slang -G COPY_MASK=2 -G KIND_MASK=2 -f rtl/flist/akb_hist.f -f dv/formal/rs.f
unique_spec: read_slang -G COPY_MASK=4 -G KIND_MASK=2 -f rtl/flist/akb_hist.f -f dv/formal/rs.f
~update: prep -flatten -top akb_fv_rs_top
update: read_slang -G RS_DEPTH=4 -I rtl/include -I dv/formal --top akb_fv_update_top rtl/akb_hist_update.v dv/formal/akb_fv_update_top.sv
update: prep -flatten -top akb_fv_update_top
~update: memory_map
~update: opt -full
~update: techmap
~update: opt -fast
setundef -zero
opt_clean

[files]
rtl rtl
dv/formal dv/formal
