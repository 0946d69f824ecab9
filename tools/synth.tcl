# Synthesis of one build at the slow corner
# Words: top, flat file list, output folder, data memory size in bytes

lassign $argv top file_list out_dir dmem_bytes

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach group {SIMPLE AO OA INVBUF} {
  read_liberty [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]
}
read_liberty $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
foreach macro [glob -nocomplain $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram*.lib] {
  read_liberty $macro
}

set sources {}
set fh [open $file_list]
foreach line [split [read $fh] "\n"] {
  if {[string trim $line] ne ""} { lappend sources [string trim $line] }
}
close $fh

set_design_rules -same_polarity
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count 8
read_rtl -top $top -define BMT_ASAP7=1 -parameter DMEM_BYTES=$dmem_bytes {*}$sources
read_sdc syn/bmt_dsp.sdc
synthesize

file mkdir $out_dir
write_netlist $out_dir/$top.v
report_worst_slack -max
report_tns -max
report_design_area
report_checks -path_count 10 -format end
report_checks
