# Slow-corner cell and macro libraries

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach group {SIMPLE AO OA INVBUF} {
  read_liberty [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]
}
read_liberty $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

# Read macros last, because the first library sets the time unit
foreach macro [glob -nocomplain $lib_dir/fakeram*.lib $lib_dir/fakeregfile*.lib] {
  read_liberty $macro
}
