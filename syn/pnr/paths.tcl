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
  foreach {check flag} {setup max hold min} {
    set scratch $::env(REPORTS_DIR)/csd_slack.tmp
    report_checks -path_delay $flag -scenes $corner -group_path_count 1 -format slack_only \
      -digits 1 > $scratch
    set scratch_handle [open $scratch r]
    set text [read $scratch_handle]
    close $scratch_handle
    file delete $scratch
    set slacks [regexp -all -inline -line {^\S+\s+(-?[\d.]+)\s*$} $text]
    if {[llength $slacks] == 0} {
      error "no slack for $check at $corner: $text"
    }
    set slack [lindex $slacks 1]
    foreach {line value} $slacks {
      if {$value < $slack} {
        set slack $value
      }
    }
    puts $handle "$check $corner $slack"
  }
}
close $handle
