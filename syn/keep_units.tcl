# ============================================================================
# keep_units.tcl : keep the unit hierarchy through synthesis
# ============================================================================

# slang names every instance's module <module>$<instance path>
set units {
  grm_rst_sync grm_cfg grm_rxp grm_ibuf grm_hdr grm_tmo grm_conn grm_xsch
  grm_xbar grm_txp grm_bcst grm_stat
}

foreach unit $units {
  setattr -mod -set keep_hierarchy 1 "$unit\$*"
}
