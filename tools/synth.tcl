# Synthesis of one build at the slow corner
# Words: top, flat file list, output folder, data memory size in bytes, and
# optionally the thread count (8 when left out)
# The output folder receives the netlist and the list of register bits that
# synthesis kept, joined or found constant.

lassign $argv top file_list out_dir dmem_bytes threads
if {$threads eq ""} { set threads 8 }

source tools/read_libs.tcl

set sources {}
set fh [open $file_list]
foreach line [split [read $fh] "\n"] {
  if {[string trim $line] ne ""} { lappend sources [string trim $line] }
}
close $fh

set_design_rules -same_polarity
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count $threads
read_rtl -top $top -define BMT_ASAP7=1 -parameter DMEM_BYTES=$dmem_bytes {*}$sources
read_sdc syn/bmt_dsp.sdc
read_sdc syn/bmt_dsp_top.sdc
file mkdir $out_dir

# Build for a period 300 ps shorter than the clock of the constraints
# Synthesis sizes each path to its own estimate, which comes out up to about
# 300 ps shorter than its path report of the same netlist, mostly in the vector
# ALU. Every report below still times against the 2,500 ps clock of the SDC.
set build_period 2200
synthesize -period $build_period -removed $out_dir/removed_registers.txt

write_netlist $out_dir/$top.v
report_worst_slack -max
report_tns -max
report_design_area
report_checks -path_count 10 -format end
report_checks

# List every failing endpoint, then the worst path into each unit
report_checks -slack_max 0 -group_path_count 100000 -format end
foreach unit {u_pipe u_lsu u_valu u_vrf u_ccu u_ldm u_host u_dma u_order u_age_guard} {
  puts "worst path into $unit"
  report_checks -to "u_core.${unit}.*"
}
foreach unit {u_pkt u_job u_arb} {
  if {[llength [get_cells -quiet ${unit}.*]] > 0} {
    puts "worst path into $unit"
    report_checks -to "${unit}.*"
  }
}
