# ============================================================================
# elab.tcl : whole-design structural checks in Yosys
# ============================================================================
set files [list]
foreach line [split [read [open rtl/grm.f]] "\n"] {
  if {[string trim $line] ne ""} { lappend files [string trim $line] }
}
yosys read_slang {*}$files --top grm_top
yosys hierarchy -check -top grm_top
yosys proc

# No latch anywhere
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# No combinational loop across the flattened design
yosys flatten
yosys opt_clean
yosys scc -expect 0
