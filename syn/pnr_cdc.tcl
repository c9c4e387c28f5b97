# Crossing figures of a routed partition with both clocks (make pnr of a
# partition whose line of syn/pnr_parts.txt names this file as LSN_PNR_CDC: the
# bus partition), run through the flow's `run` target after syn/pnr_sta.tcl,
# on the same design: 6_final.odb, 6_final.sdc (the partition's constraints as
# the flow kept them, with the maximum delays of syn/lsn_cdc.sdc), the
# extracted parasitics and propagated clocks (-ignore_clock_latency takes the
# clock trees out of the bounded paths). Writes reports/pnr_cdc.rpt, one line a
# direction and corner, read and required by syn/pnr_report.py:
#   crossing <from> <to> <corner> endpoints <n> bounded <n> ws <ps> violators <n>
# (endpoints: every endpoint of a path from one clock to the other; bounded:
# those whose check is the maximum delay), and reports/pnr_cdc_paths.rpt with
# the worst paths of each direction in full. A direction without an endpoint
# stops the script: a clock group or false path would hide every crossing.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "pnr_cdc: $spef not found (the flow's extraction did not run)"
}
read_spef $spef
set_propagated_clock [all_clocks]
foreach clk {clk_core clk_bus} {
  if {![llength [get_clocks -quiet $clk]]} {
    error "pnr_cdc: no clock $clk in 6_final.sdc"
  }
}

set dirs {{clk_core clk_bus} {clk_bus clk_core}}
set lines {}
foreach corner {WC BC} {
  foreach dir $dirs {
    lassign $dir from to
    set n 0
    set nb 0
    set nviol 0
    set worst ""
    foreach pe [find_timing_paths -path_delay max -corner $corner -from [get_clocks $from] \
                  -to [get_clocks $to] -group_path_count 1000000 -endpoint_path_count 1] {
      incr n
      if {[$pe is_path_delay]} {
        incr nb
      }
      set s [sta::time_sta_ui [$pe slack]]
      if {$worst eq "" || $s < $worst} {
        set worst $s
      }
      if {$s < 0} {
        incr nviol
      }
    }
    if {$n == 0} {
      error "pnr_cdc: no path from $from to $to at corner $corner"
    }
    lappend lines [format "crossing %s %s %s endpoints %d bounded %d ws %.1f violators %d" \
      $from $to $corner $n $nb $worst $nviol]
  }
}

set out [open $::env(REPORTS_DIR)/pnr_cdc.rpt w]
puts $out "# $::env(DESIGN_NAME): crossings, 6_final.odb, 6_final.spef, propagated clocks"
foreach line $lines {
  puts $out $line
}
close $out

sta::redirect_file_begin $::env(REPORTS_DIR)/pnr_cdc_paths.rpt
foreach corner {WC BC} {
  foreach dir $dirs {
    lassign $dir from to
    puts "Crossing paths $from -> $to, corner $corner, the 5 worst endpoints"
    report_checks -path_delay max -corner $corner -from [get_clocks $from] -to [get_clocks $to] \
      -group_path_count 5 -endpoint_path_count 1 -fields {input_pins fanout cap slew} -digits 1
  }
}
sta::redirect_file_end
puts "pnr_cdc: $::env(REPORTS_DIR)/pnr_cdc.rpt"
