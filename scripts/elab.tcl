# ============================================================================
# elab.tcl : whole-design structural checks in Yosys
# ============================================================================
set files [list]
foreach line [split [read [open rtl/grm.f]] "\n"] {
  if {[string trim $line] ne ""} { lappend files [string trim $line] }
}
# The RAM wrappers hold simulation models in this build and IHP macros in the
# shipped one, so they are checked as black boxes. Each instance is elaborated
# with its own parameters first and then emptied, which keeps its port widths.
yosys read_slang {*}$files --top grm_top --best-effort-hierarchy
yosys blackbox grm_ram_1p* grm_ram_2p*
yosys hierarchy -check -top grm_top
yosys proc

# Undriven and multiply driven nets, module by module before flattening
yosys check -assert

# No latch anywhere
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# No combinational loop across the flattened design
yosys flatten
yosys opt_clean
yosys scc -expect 0
