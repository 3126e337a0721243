# ============================================================================
# grm_fv.sby : tracked-packet proofs of grm_top at three ports and two VCs
# ============================================================================

[tasks]
cover
data
count
latency

[options]
cover: mode cover
cover: depth 20
data: mode bmc
data: depth 19
count: mode bmc
count: depth 19
latency: mode bmc
latency: depth 19

vcd_sim on

[engines]
smtbmc bitwuzla

[script]
cover: tcl grm_fv_read.tcl grm_fv_top grm_ram_1p.sv grm_ram_2p.sv grm_secded_enc.sv grm_secded_dec.sv grm_fv_top.sv
data: tcl grm_fv_read.tcl grm_fv_top grm_ram_1p.sv grm_ram_2p.sv grm_secded_enc.sv grm_secded_dec.sv grm_fv_top.sv -G CHECKS=1
count: tcl grm_fv_read.tcl grm_fv_top grm_ram_1p.sv grm_ram_2p.sv grm_secded_enc.sv grm_secded_dec.sv grm_fv_top.sv -G CHECKS=2
latency: tcl grm_fv_read.tcl grm_fv_top grm_ram_1p.sv grm_ram_2p.sv grm_secded_enc.sv grm_secded_dec.sv grm_fv_top.sv -G CHECKS=4

[files]
rtl ../../rtl
grm_fv_read.tcl
grm_ram_1p.sv
grm_ram_2p.sv
grm_secded_enc.sv
grm_secded_dec.sv
grm_fv_top.sv
