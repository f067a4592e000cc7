# gatesyn script for one build onto the slow-corner ASAP7 libraries, with its reports.
# Words: TOP FILE_LIST SDC OUT_DIR LIB_DIR THREADS RESET [NAME=VALUE | MACRO ..]
# A word without = names a macro cell of the platform, whose MACRO.lib lies in LIB_DIR.

lassign $argv top file_list sdc out_dir lib_dir threads reset
set parameters {}
set macros {}
foreach word [lrange $argv 7 end] {
  if {[string first = $word] >= 0} {
    lappend parameters $word
  } else {
    lappend macros $word
  }
}
file mkdir $out_dir

# Libraries, the sequential one first because it sets the time unit (ps)
foreach name {SEQ_RVT_SS_nldm_220123.lib AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
              OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $lib_dir/asap7sc7p5t_$name
}

# Macro libraries count in ns, so they come after the cells. Their instances stay black
# boxes with this timing, and no simulation model of them is read.
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Sources, paths from the repository root
set sources {}
set list_file [open $file_list r]
foreach line [split [read $list_file] \n] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line] && ![string match "//*" $line]} {
    lappend sources $line
  }
}
close $list_file

set read_options [list -top $top]
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}
read_rtl {*}$read_options {*}$sources

# Units stay as modules for the per-unit report, with logic optimised across them
set_keep_hierarchy -all -across
set_thread_count $threads
set_reset_inputs $reset
set_design_rules -same_polarity
read_sdc $sdc

# We aim at 85% of the period to leave room for placement and routing, and build the
# buffer trees of wide nets here, so that the timing report sees them.
set_layout_estimate -figures {aim 0.85 hand_over 0}
synthesize

# Reports
report_results > $out_dir/results.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 20 -digits 1 > $out_dir/timing.txt
report_checks -format end -path_count 1000000 -digits 1 > $out_dir/endpoints.txt
report_cell_usage > $out_dir/cells.txt
write_netlist $out_dir/netlist.v
