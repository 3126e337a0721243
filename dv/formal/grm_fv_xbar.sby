# ============================================================================
# grm_fv_xbar.sby : crossbar pipeline, every grant once with its word
# ============================================================================

[tasks]
prove

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
tcl grm_fv_read.tcl grm_fv_xbar grm_fv_xbar.sv

[files]
rtl ../../rtl
grm_fv_read.tcl
grm_fv_xbar.sv
