# ============================================================================
# sta.tcl : corner timing of the netlists before and after buffering
# ============================================================================

# Design
# OpenROAD builds a database of the linked netlists, so it needs the LEF
# views of the cells and macros as well as their timing.
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib $::env([string toupper $corner]_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef $::env(ADDITIONAL_LEFS) {
  read_lef $lef
}
foreach netlist $::env(SYN_NETLISTS) {
  read_verilog $netlist
}
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)
set_dont_use $::env(DONT_USE_CELLS)

# Wire load
# Nothing is placed, so every net takes the wire of the default model of
# the standard-cell library (1k) by its fanout, before and after buffering.
# The model that the library selects by area would be 500k for the block,
# which loads a net of one pin with 0.38 pF, more than a cell may drive.
set_wire_load_model -name 1k

# Resets
# The reset nets reach most registers, and their delays mean little until
# they are buffered along the placement. Paths from the reset sources and
# into the asynchronous reset pins are left to the placed design, and only
# data pins are timed here.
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

# SRAM inputs
# A flop often drives an SRAM input directly, and the macros ask for more
# hold than such a path has before the clock tree is built. Hold at these
# pins is left to the hold repair of the layout flow, so it is listed here
# by pin and kept out of the hold figures, and make pnr checks it again.
set macro_inputs {}
foreach cell [get_cells -hierarchical -filter "ref_name =~ RM_IHPSG13_*" *] {
  foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
    lappend macro_inputs $pin
  }
}
set macro_names [dict create]
foreach pin $macro_inputs {
  dict set macro_names [get_full_name $pin] 1
}

# Endpoints by unit
# A register belongs to the unit instance named by the first level of its
# path, and the output ports form a group of their own. The hold endpoints
# of a unit leave out the SRAM inputs.
proc unit_endpoints { } {
  global macro_inputs macro_names
  set unit_pins [dict create ports [all_outputs]]
  set hold_pins [dict create ports [all_outputs]]
  set seen [dict create]
  foreach pin [concat [all_registers -data_pins] $macro_inputs] {
    set name [get_full_name $pin]
    if { [dict exists $seen $name] } {
      continue
    }
    dict set seen $name 1
    set cell [get_full_name [get_cells -of_objects $pin]]
    set slash [string first / $cell]
    set unit [expr {$slash < 0 ? "top" : [string range $cell 0 [expr {$slash - 1}]]}]
    dict lappend unit_pins $unit $pin
    if { ![dict exists $macro_names $name] } {
      dict lappend hold_pins $unit $pin
    }
  }
  return [list $unit_pins $hold_pins]
}

# Worst hold slack of the endpoints given, or "none"
proc worst_hold { pins corner } {
  set worst none
  foreach path [find_timing_paths -to $pins -corner $corner -path_delay min \
                  -group_path_count 1 -endpoint_path_count 1] {
    set slack [get_property $path slack]
    if { $worst eq "none" || $slack < $worst } {
      set worst $slack
    }
  }
  return $worst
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

proc buffer_count { } {
  llength [get_cells -hierarchical -filter "ref_name =~ sg13g2_buf_*" *]
}

# Figures of one netlist state, one a line, each led by the state's name
proc report_state { report state } {
  global macro_inputs
  puts $report [format "%s cells %d buffers %d area %.0f" $state \
    [sta::network_leaf_instance_count] [buffer_count] [expr {[rsz::design_area] * 1e12}]]
  lassign [unit_endpoints] unit_pins hold_pins
  set all_hold_pins [concat {*}[dict values $hold_pins]]
  foreach corner {slow fast} {
    set hold [worst_hold $all_hold_pins $corner]
    if { $hold eq "none" } {
      error "no hold path at the $corner corner"
    }
    puts $report "$state $corner setup_wns [format %.3f [worst_slack -corner $corner -max]]"
    puts $report "$state $corner hold_wns [format %.3f $hold]"
    puts $report "$state $corner setup_tns [format %.3f [total_negative_slack -corner $corner -max]]"

    # Failing hold at the SRAM inputs, worst pin first
    set failing {}
    if { [llength $macro_inputs] > 0 } {
      set failing [find_timing_paths -to $macro_inputs -corner $corner -path_delay min \
                     -group_path_count 100000 -endpoint_path_count 1 -slack_max 0 -sort_by_slack]
    }
    if { [llength $failing] == 0 } {
      puts $report "$state $corner macro_hold 0 none"
    } else {
      set worst [lindex $failing 0]
      puts $report [format "%s %s macro_hold %d %.3f %s" $state $corner [llength $failing] \
        [get_property $worst slack] [get_full_name [get_property $worst endpoint]]]
    }
  }

  # Pins over the limits of the library, by check
  # sta::max_fanout_violation_count crashes in this OpenROAD, so the
  # violators are counted from the report instead.
  set file $::env(REPORTS_DIR)/sta_${state}_limits.txt
  report_check_types -max_slew -max_capacitance -max_fanout -violators > $file
  set counts [dict create slew 0 capacitance 0 fanout 0]
  set check ""
  set stream [open $file]
  while { [gets $stream line] >= 0 } {
    if { [regexp {^max (slew|capacitance|fanout)$} $line -> name] } {
      set check $name
    } elseif { $check ne "" && [string match "*(VIOLATED)" $line] } {
      dict incr counts $check
    }
  }
  close $stream
  puts $report [format "%s violations slew %d capacitance %d fanout %d" $state \
    [dict get $counts slew] [dict get $counts capacitance] [dict get $counts fanout]]

  # Worst setup at the slow corner and hold at the fast corner, per unit
  # A search frees the paths of the one before, so each is read at once.
  dict for {unit pins} $unit_pins {
    set hold_slack none
    if { [dict exists $hold_pins $unit] } {
      set hold_slack [worst_hold [dict get $hold_pins $unit] fast]
    }
    set lines {}
    foreach path [find_timing_paths -to $pins -corner slow -path_delay max \
                    -group_path_count 5 -endpoint_path_count 1 -sort_by_slack] {
      lappend lines [path_line $path]
    }
    if { [llength $lines] == 0 || $hold_slack eq "none" } {
      puts $report "$state unit $unit unconstrained"
      continue
    }
    puts $report [format "%s unit %s setup %s hold %.3f" $state $unit [lindex $lines 0 0] $hold_slack]
    foreach line $lines {
      puts $report "$state path $unit $line"
    }
  }
  flush $report

  report_checks -corner slow -path_delay max -group_path_count 10 \
    -fields {fanout cap slew} > $::env(REPORTS_DIR)/sta_${state}_slow_setup.txt
  report_checks -corner fast -path_delay min -group_path_count 10 \
    > $::env(REPORTS_DIR)/sta_${state}_fast_hold.txt
}

# Summary
# The netlist is timed as synthesized, and again after its ABC buffers are
# removed and repair_design has buffered it for slew, capacitance and fanout
# with no placement. Without its pre-placement mode, repair_design left
# nets of more than a hundred loads unbuffered in the unplaced netlist.
set report [open $::env(REPORTS_DIR)/sta_summary.txt w]
set names {}
foreach source $reset_sources {
  lappend names [get_full_name $source]
}
puts $report "reset_sources [lsort $names]"

set start [clock seconds]
report_state $report synth
puts "synth state timed in [expr {[clock seconds] - $start}] s"

# The command and its run time go into the summary with the figures
set repair_args {-pre_placement}
puts $report "buffering repair_design $repair_args"

set start [clock seconds]
remove_buffers
repair_design {*}$repair_args
set buffer_time [expr {[clock seconds] - $start}]
puts "buffered in $buffer_time s"
puts $report "buffering_time $buffer_time"

set start [clock seconds]
report_state $report buffered
puts "buffered state timed in [expr {[clock seconds] - $start}] s"
close $report
