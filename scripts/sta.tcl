# ============================================================================
# sta.tcl : corner timing of the synthesized netlists
# ============================================================================

# Design
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib $::env([string toupper $corner]_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
foreach netlist $::env(SYN_NETLISTS) {
  read_verilog $netlist
}
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# Resets
# The reset nets are not buffered before placement, so their delays mean
# nothing yet. Paths from the reset sources and into the asynchronous reset
# pins are left to the placed design, and only data pins are timed here.
# A register without reset has its reset pin tied off and gives no source.
set reset_pins [all_registers -async_pins]
set reset_sources {}
foreach source [get_fanin -to $reset_pins -startpoints_only -flat] {
  if { [get_property $source is_port] || [get_property $source is_register_clock] } {
    lappend reset_sources $source
  }
}
set_false_path -from $reset_sources
set_false_path -to $reset_pins

# Endpoints by unit
# A register belongs to the unit instance named by the first level of its
# path, and the output ports form a group of their own.
set unit_pins [dict create ports [all_outputs]]
foreach pin [all_registers -data_pins] {
  set cell [get_full_name [get_cells -of_objects $pin]]
  set slash [string first / $cell]
  set unit [expr {$slash < 0 ? "top" : [string range $cell 0 [expr {$slash - 1}]]}]
  dict lappend unit_pins $unit $pin
}

# Logic levels and buffers of a path, not counting its start cell
proc path_levels { path } {
  set cells {}
  foreach point [lrange [get_property $path points] 1 end] {
    set pin [get_property $point pin]
    if { ![get_property $pin is_port] && [get_property $pin direction] eq "output" } {
      lappend cells [get_cells -of_objects $pin]
    }
  }
  set buffers 0
  foreach cell $cells {
    if { [string match sg13g2_buf_* [get_property $cell ref_name]] } {
      incr buffers
    }
  }
  return [list [expr {[llength $cells] - $buffers}] $buffers]
}

proc path_line { path } {
  format "%.3f %s %s %s" [get_property $path slack] [path_levels $path] \
    [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]
}

# Summary, one figure a line
set report [open $::env(REPORTS_DIR)/sta_summary.txt w]
set names {}
foreach source $reset_sources {
  lappend names [get_full_name $source]
}
puts $report "reset_sources [lsort $names]"
foreach corner {slow fast} {
  puts $report "$corner setup_wns [format %.3f [worst_slack -corner $corner -max]]"
  puts $report "$corner hold_wns [format %.3f [worst_slack -corner $corner -min]]"
  puts $report "$corner setup_tns [format %.3f [total_negative_slack -corner $corner -max]]"
}

# Worst setup at the slow corner and hold at the fast corner, per unit
# A search frees the paths of the one before, so each is read at once.
dict for {unit pins} $unit_pins {
  set hold [find_timing_paths -to $pins -corner fast -path_delay min \
              -group_path_count 1 -endpoint_path_count 1]
  set hold_slack [expr {[llength $hold] ? [get_property [lindex $hold 0] slack] : "none"}]
  set lines {}
  foreach path [find_timing_paths -to $pins -corner slow -path_delay max \
                  -group_path_count 5 -endpoint_path_count 1 -sort_by_slack] {
    lappend lines [path_line $path]
  }
  if { [llength $lines] == 0 || $hold_slack eq "none" } {
    puts $report "unit $unit unconstrained"
    continue
  }
  puts $report [format "unit %s setup %s hold %.3f" $unit [lindex $lines 0 0] $hold_slack]
  foreach line $lines {
    puts $report "path $unit $line"
  }
}
close $report

# Full paths
report_checks -corner slow -path_delay max -group_path_count 10 \
  -fields {fanout cap slew} > $::env(REPORTS_DIR)/sta_slow_setup.txt
report_checks -corner fast -path_delay min -group_path_count 10 \
  > $::env(REPORTS_DIR)/sta_fast_hold.txt
