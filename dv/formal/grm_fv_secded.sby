# ============================================================================
# grm_fv_secded.sby : SECDED round trip, every word and every upset
# ============================================================================

[tasks]
prove

[options]
mode bmc
depth 1

[engines]
smtbmc bitwuzla

[script]
tcl grm_fv_read.tcl grm_fv_secded grm_fv_secded.sv

[files]
rtl ../../rtl
grm_fv_read.tcl
grm_fv_secded.sv
