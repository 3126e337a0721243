# ============================================================================
# fanout.tcl : flattened gate netlist for the flop fanout count
# ============================================================================
set files [list]
foreach line [split [read [open rtl/grm.f]] "\n"] {
  if {[string trim $line] ne ""} { lappend files [string trim $line] }
}
set out $::env(FANOUT_BLIF)

# The RAMs are black boxes as in elab.tcl. The copies of a replicated bit
# keep their own modules, as they do in synthesis. The optimization runs
# once more on single gates and flops, as in synthesis, so that a copy that
# is not kept apart is merged here as well.
#
# The flattened gate netlist needs more than 7 GB of memory from techmap on.
yosys read_slang {*}$files --top grm_top --best-effort-hierarchy
yosys blackbox grm_ram_1p* grm_ram_2p*
yosys hierarchy -check -top grm_top
yosys setattr -mod -set keep_hierarchy 1 {grm_copy_reg$*}
yosys proc
yosys flatten
yosys opt -full
yosys wreduce
yosys opt_clean
yosys techmap
yosys opt -fast
yosys write_blif -icells -conn -attr -cname $out
