# gatesyn script: one build at the ASAP7 slow corner
# Arguments: build number (0 large, 1 small, 2 reduced), output folder,
# "stages" to keep the inner stages for eqcheck or "-", and the top module
# (swl_lpm when left out), whose file list and SDC carry its name.
lassign $argv build out stages top
if {$top eq ""} {
  set top swl_lpm
}
set root $::env(SWL_ROOT)
set libdir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
file mkdir $out
set_thread_count 2

# Standard cells first, macros last
read_liberty [glob $libdir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]
foreach group {SIMPLE INVBUF AO OA} {
  read_liberty [glob $libdir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib.gz]
}
read_liberty $libdir/fakeram_256x64.lib
read_liberty $libdir/fakeregfile_128x64.lib

# The cells that the layout flow's platform bars
set_dont_use -quiet {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Sources from the file list
set sources {}
set list [open $root/rtl/$top.f]
foreach line [split [read $list] "\n"] {
  set line [string map [list {${SWL_ROOT}} $root] [string trim $line]]
  if {$line eq "" || [string match "+incdir+*" $line]} {
    continue
  }
  lappend sources $line
}
close $list

# Registers keep the polarity of the source, so that eqcheck can pair them
set_design_rules -same_polarity
read_rtl -top $top -include $root/rtl/common -parameter Build=$build $sources
link_design $top
read_sdc $root/syn/$top.sdc
if {$stages eq "stages"} {
  file delete -force $out/stages
  synthesize -stages $out/stages
} else {
  synthesize
}

# Reports
report_results > $out/report.txt
report_design_area >> $out/report.txt
report_memories >> $out/report.txt
report_cell_usage >> $out/report.txt
report_estimate -path_count 4 > $out/estimate.txt
report_worst_slack -max > $out/worst_slack.txt
report_checks -path_count 300 -format end > $out/paths.txt
report_checks -path_count 3 >> $out/paths.txt
write_verilog $out/$top.v
