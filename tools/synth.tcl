proc list_files {list_file} {
  set files {}
  set handle [open $list_file]
  foreach line [split [read $handle] "\n"] {
    regsub {//.*$} $line {} line
    set line [string trim $line]
    if {$line ne ""} {
      lappend files $line
    }
  }
  close $handle
  return $files
}

set top $env(SYNTH_TOP)
set out $env(SYNTH_OUT)
set_thread_count $env(SYNTH_THREADS)

# standard cells first, since the first library sets the units
foreach lib $env(SYNTH_LIBS) {
  read_liberty $lib
}
set_dont_use $env(SYNTH_DONT_USE)
read_lef $env(SYNTH_LEFS)

set sources {}
foreach list_file $env(SYNTH_LISTS) {
  lappend sources {*}[list_files $list_file]
}
read_rtl -top $top -ignore_assertions {*}$sources

set_design_rules -same_polarity -keep_macros
set_reset_inputs rst_n
read_sdc $env(SYNTH_SDC)
synthesize -effort $env(SYNTH_EFFORT) -removed $out/removed.txt -stages $out/stages

report_results > $out/results.txt
report_estimate -path_count 20 > $out/estimate.txt
report_checks -path_count 20 > $out/paths.txt
report_checks -path_count 200 -format end > $out/endpoints.txt
report_cell_usage > $out/cells.txt
report_design_area > $out/area.txt
write_netlist $out/$top.v
