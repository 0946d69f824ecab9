# Synthesis of one layout unit at the slow corner
# Words: top, flat file list, output folder, parameters as NAME=VALUE

lassign $argv top file_list out_dir parameters

source tools/read_libs.tcl

set sources {}
set fh [open $file_list]
foreach line [split [read $fh] "\n"] {
  if {[string trim $line] ne ""} { lappend sources [string trim $line] }
}
close $fh

set parameter_options {}
foreach parameter $parameters {
  lappend parameter_options -parameter $parameter
}

# Keep RAM macros whose read data the logic drops, because the equivalence
# reference keeps them and a macro without a partner leaves the proof open
set_design_rules -same_polarity -keep_macros
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count 3
read_rtl -top $top -define BMT_ASAP7=1 {*}$parameter_options {*}$sources
read_sdc syn/bmt_dsp.sdc
file mkdir $out_dir

# Build for 2,200 ps as the whole-build script does, and report at 2,500 ps
synthesize -period 2200 -stages $out_dir/stages
write_netlist $out_dir/$top.v
report_worst_slack -max
report_tns -max
report_design_area
report_checks
