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
bmc: depth 24

[engines]
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL -D GRM_NUM_PORTS=3 -D GRM_NUM_VCS=2 -D GRM_NUM_VNS=2 -D GRM_BUF_WORDS=64 -f rtl/grm.f grm_fv_top.sv --top grm_fv_top
prep -top grm_fv_top

[files]
rtl ../../rtl
grm_fv_top.sv
