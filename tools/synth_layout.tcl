# gatesyn tools/synth_layout.tcl TOP FILE_LIST SDC OUT_DIR PARAMS THREADS EFFORT LIB...
lassign $argv top file_list sdc out_dir params threads effort
set libs [lrange $argv 7 end]
file mkdir $out_dir
set_thread_count $threads

foreach lib $libs {
  read_liberty $lib
}

set sources {}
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
foreach assignment $params {
  lappend options -parameter $assignment
}
read_rtl {*}$options {*}$sources

# registers keep their polarity, so that the equivalence checker pairs them
set_design_rules -same_polarity
read_sdc $sdc

# aim 100 ps short of the layout's clock, which leaves room for wires and hold buffers
set_clock_uncertainty -setup 150 [get_clocks clk]
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
synthesize -effort $effort -stages $out_dir/stages
report_results
report_checks
report_cell_usage
write_netlist $out_dir/$top.v
