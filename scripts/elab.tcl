# ============================================================================
# elab.tcl : whole-design structural checks in Yosys
# ============================================================================
yosys -import
set files [list]
foreach line [split [read [open rtl/grm.f]] "\n"] {
  if {[string trim $line] ne ""} { lappend files [string trim $line] }
}
read_slang {*}$files --top grm_top
hierarchy -check -top grm_top
proc
flatten
opt_clean
check -assert
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
stat
