# gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR PARAMS LIB...
lassign $argv top file_list sdc out_dir params
set libs [lrange $argv 5 end]
file mkdir $out_dir

foreach lib $libs {
  read_liberty $lib
}

set sources {}
set list_dir [file dirname [file normalize $file_list]]
set handle [open $file_list r]
foreach line [split [read $handle] "\n"] {
  set line [string trim [lindex [split $line "#"] 0]]
  if {$line eq "" || [string match "+*" $line] || [string match "-*" $line] || [string match "//*" $line]} {
    continue
  }
  lappend sources $line
}
close $handle

set options [list -top $top -include include -define SYNTHESIS=1]
foreach assignment [split $params ","] {
  if {$assignment ne ""} {
    lappend options -parameter $assignment
  }
}
read_rtl {*}$options {*}$sources
read_sdc $sdc
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
synthesize
report_results
report_checks -path_count 20 -format end
report_checks
report_estimate -path_count 4
report_cell_usage
write_netlist $out_dir/$top.v
