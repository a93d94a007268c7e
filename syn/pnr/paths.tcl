# Worst setup and hold paths of a finished unit layout, both corners

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set out $::env(REPORTS_DIR)/csd_paths.rpt
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -format end > $out
report_checks -path_delay min -group_path_count 20 -endpoint_path_count 1 \
  -format end >> $out
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} >> $out
report_checks -path_delay min -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} >> $out

# Worst slack per corner, for syn/pnr_report.py
set handle [open $::env(REPORTS_DIR)/csd_corners.txt w]
foreach corner {WC BC} {
  foreach {check flag} {setup -max hold -min} {
    with_output_to_variable text {
      report_worst_slack $flag -corner $corner -digits 1
    }
    if {![regexp {worst slack\s+(-?[\d.]+)} $text -> slack]} {
      error "no worst slack for $check at $corner: $text"
    }
    puts $handle "$check $corner $slack"
  }
}
close $handle
