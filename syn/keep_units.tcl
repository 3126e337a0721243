# ============================================================================
# keep_units.tcl : keep the unit hierarchy through synthesis
# ============================================================================

# slang names every instance's module <module>$<instance path>
# The copies of a replicated status bit are kept apart too, or the flops
# with one input would be merged.
set units {
  grm_rst_sync grm_cfg grm_rxp grm_ibuf grm_hdr grm_tmo grm_conn grm_xsch
  grm_xbar grm_txp grm_bcst grm_stat grm_copy_reg
}

foreach unit $units {
  setattr -mod -set keep_hierarchy 1 "$unit\$*"
}

# Units run apart
# A unit synthesized in a run of its own stands here as a black box under its
# own name. It is cut out after elaboration because slang would give a black
# box of its own every parameter, which OpenSTA cannot read.
if { [info exists ::env(SYN_SPLIT)] } {
  foreach unit $::env(SYN_SPLIT) {
    foreach module [tee -q -s result.string select -list-mod "$unit\$*"] {
      blackbox $module
      setparam -type $unit "t:$module"
      yosys rename $module $unit
    }
  }
}
