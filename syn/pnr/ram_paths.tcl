# Worst setup path from the RAM read data at each corner

# Write the worst path through the read data pins of the RAM macros, which
# cross the die into the logic that reads them, to PREFIX_CORNER.rpt. A unit
# without macros, or a query that fails, says so in PREFIX.rpt.
proc report_ram_data_paths { prefix } {
  set note "read data paths in ${prefix}_CORNER.rpt"
  if {[catch {
    set macros [get_cells -quiet -hierarchical -filter "ref_name =~ fakeram*"]
    set pins [get_pins -quiet -of_objects $macros -filter "direction == output"]
    if {[llength $pins] == 0} {
      set note "no RAM macro read data pins"
    } else {
      foreach corner $::env(CORNERS) {
        report_checks -path_delay max -corner $corner -through $pins -format full \
          -digits 2 > ${prefix}_${corner}.rpt
      }
    }
  } message]} {
    set note "query failed: $message"
  }
  set out [open ${prefix}.rpt w]
  puts $out $note
  close $out
}
