# Synthesis of one build at the ASAP7 slow corner.
# Arguments: build number (0 large, 1 small) and output folder.
lassign $argv build out
set root $::env(SWL_ROOT)
set libdir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
file mkdir $out

# Standard cells first, macros last
read_liberty [glob $libdir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]
foreach group {SIMPLE INVBUF AO OA} {
  read_liberty [glob $libdir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib.gz]
}
read_liberty $libdir/fakeram_256x64.lib
read_liberty $libdir/fakeregfile_128x64.lib

# Sources from the file list
set sources {}
set list [open $root/rtl/swl_lpm.f]
foreach line [split [read $list] "\n"] {
  set line [string map [list {${SWL_ROOT}} $root] [string trim $line]]
  if {$line eq "" || [string match "+incdir+*" $line]} {
    continue
  }
  lappend sources $line
}
close $list

read_rtl -top swl_lpm -include $root/rtl/common -parameter Build=$build $sources
link_design swl_lpm
read_sdc $root/syn/swl_lpm.sdc
synthesize

# Reports
set report [open $out/report.txt w]
puts $report "build $build"
close $report
report_results >> $out/report.txt
report_design_area >> $out/report.txt
report_memories >> $out/report.txt
report_cell_usage >> $out/report.txt
report_worst_slack -max >> $out/report.txt
report_worst_slack -min >> $out/report.txt
report_checks -path_count 300 -format end >> $out/report.txt
report_checks -path_count 3 >> $out/report.txt
write_verilog $out/swl_lpm.v
