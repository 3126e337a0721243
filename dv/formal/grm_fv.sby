# ============================================================================
# grm_fv.sby : proofs of grm_top at three ports and two VCs
# ============================================================================

[tasks]
cover
bmc

[options]
cover: mode cover
cover: depth 60
bmc: mode bmc
bmc: depth 20

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
tcl grm_fv_read.tcl grm_fv_top grm_ram_1p.sv grm_ram_2p.sv grm_secded_enc.sv grm_secded_dec.sv grm_fv_top.sv

[files]
rtl ../../rtl
grm_fv_read.tcl
grm_ram_1p.sv
grm_ram_2p.sv
grm_secded_enc.sv
grm_secded_dec.sv
grm_fv_top.sv
