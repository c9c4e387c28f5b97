# Sign-off figures of a routed partition (make pnr), run through the flow's
# `run` target after `finish`, so that the flow's environment (libraries of
# both corners, results and reports folders) is set. Reads 6_final.odb with
# the parasitics the flow extracted (6_final.spef) and writes
# reports/pnr_signoff.rpt, one figure a line, read by syn/pnr_report.py:
#   setup <corner> wns <ps> tns <ps> violators <n>
#   hold  <corner> ws  <ps> violators <n>
#   unrouted <n>
# A figure that cannot be computed is not written: the report script fails.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "pnr_sta: $spef not found (the flow's extraction did not run)"
}
read_spef $spef
set_propagated_clock [all_clocks]

set out [open $::env(REPORTS_DIR)/pnr_signoff.rpt w]
puts $out "# $::env(DESIGN_NAME): 6_final.odb, 6_final.spef, propagated clocks"
foreach corner {WC BC} {
  foreach {kind delay} {setup max hold min} {
    set worst ""
    set tns 0.0
    set nviol 0
    foreach pe [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1000000 \
                  -endpoint_path_count 1 -sort_by_slack] {
      set s [sta::time_sta_ui [$pe slack]]
      if {$worst eq "" || $s < $worst} {
        set worst $s
      }
      if {$s < 0} {
        set tns [expr {$tns + $s}]
        incr nviol
      }
    }
    if {$worst eq ""} {
      error "pnr_sta: no $kind path at corner $corner"
    }
    if {$kind eq "setup"} {
      puts $out [format "setup %s wns %.1f tns %.1f violators %d" $corner $worst $tns $nviol]
    } else {
      puts $out [format "hold %s ws %.1f violators %d" $corner $worst $nviol]
    }
  }
}

# Signal nets with two or more pins and no routed wire.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  set type [$net getSigType]
  if {$type eq "POWER" || $type eq "GROUND"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "unrouted $unrouted"
close $out
puts "pnr_sta: $::env(REPORTS_DIR)/pnr_signoff.rpt"
