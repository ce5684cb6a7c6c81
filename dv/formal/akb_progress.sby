# ==============================================================================
# akb_progress.sby
# Restart block within the repair limit
# ==============================================================================

[tasks]
one_hart
two_hart

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
one_hart: read_slang -G TWO_HART=0 -f dv/formal/progress.f
two_hart: read_slang -G TWO_HART=1 -f dv/formal/progress.f
prep -flatten -top akb_fv_progress_top
setundef -zero
opt_clean

[files]
rtl rtl
dv/formal dv/formal
