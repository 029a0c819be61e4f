source [file join [file dirname [file normalize [info script]]] .. signoff.tcl]

# worst paths by corner
set paths_file $::env(REPORTS_DIR)/corner_paths.txt
close [open $paths_file w]
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -group_path_count 10 -format summary >> $paths_file
    report_checks -path_delay $delay -corner $corner -fields {slew cap fanout} >> $paths_file
  }
}
