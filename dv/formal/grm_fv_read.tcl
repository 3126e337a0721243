# ============================================================================
# grm_fv_read.tcl : reads the RTL and a harness at proof sizes
# ============================================================================
# Arguments: top module, then harness files and read_slang options such as
# -G NAME=VALUE. A harness file named like an RTL file stands in for it.
set top [lindex $argv 0]
set extra [list]
set options [list]
foreach arg [lrange $argv 1 end] {
  if {[string match "-*" $arg] || [string match "*=*" $arg]} { lappend options $arg } else { lappend extra $arg }
}
set files [list]
foreach line [split [read [open rtl/grm.f]] "\n"] {
  set name [string trim $line]
  if {$name ne "" && [lsearch -exact $extra [file tail $name]] < 0} { lappend files $name }
}
lappend files {*}$extra

yosys read_slang -D FORMAL -D GRM_NUM_PORTS=3 -D GRM_NUM_VCS=2 -D GRM_NUM_VNS=2 \
  -D GRM_BUF_WORDS=64 {*}$options {*}$files --top $top
yosys prep -top $top

# An X constant of the RTL may take any value
yosys setundef -anyseq
