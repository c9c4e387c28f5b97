# Static timing of the synthesized netlist (before placement), run by make
# synth through the flow's `run` target, so that the flow's environment
# (libraries of both corners, LEFs, results and reports folders) is set.
#
# Before placement the reset nets are single unbuffered nets with thousands of
# loads, so only data pins are timed: recovery and removal checks on the
# asynchronous reset pins and the arcs from those pins to the outputs are
# left out. Clocks are ideal; wires have no load (no placement yet).
# Setup is reported at the slow corner (WC); hold is not meaningful before
# clock-tree synthesis and is not reported.
#
# Where both clocks exist (lsn_npu, the bus partition) a crossing section
# gives, per direction, the endpoints of the paths between the clocks, how many
# carry the maximum delay of syn/lsn_cdc.sdc and the worst slack, then the
# worst crossing paths in full; synth_sta<suffix>_cdc.rpt lists every crossing
# endpoint. A direction without a bounded endpoint, or a crossing endpoint
# without the bound, fails the script once the reports are written.
#
# A second set of constraints can be timed on the same netlist: with
# LSN_STA_SDC=<file in the results folder> (make synth-unit of a partition
# wrapper copies its layout constraints there as 1_synth_part.sdc:
# syn/lsn_part.sdc, or the SDC_FILE of its line in syn/pnr_parts.txt) the design is
# loaded with that file instead of the flow's 1_synth.sdc, and every report
# below is named with LSN_STA_SUFFIX (synth_sta<suffix>.rpt and so on), so
# that the layout's port budgets can be read before placement beside the
# synthesis budgets of syn/lsn_unit.sdc.
source $::env(SCRIPTS_DIR)/load.tcl
set lsn_sdc 1_synth.sdc
set sfx ""
if {[info exists ::env(LSN_STA_SDC)] && $::env(LSN_STA_SDC) ne ""} {
  set lsn_sdc $::env(LSN_STA_SDC)
  if {![info exists ::env(LSN_STA_SUFFIX)] || $::env(LSN_STA_SUFFIX) eq ""} {
    error "sta_synth.tcl: LSN_STA_SDC needs LSN_STA_SUFFIX"
  }
  set sfx $::env(LSN_STA_SUFFIX)
}
load_design 1_synth.odb $lsn_sdc

sta::set_recovery_removal_checks_enabled 0
sta::set_preset_clr_arcs_enabled 0

# lsn_npu has both clocks; a unit alone (make synth-unit) only clk_core
set lsn_groups {}
foreach clk {clk_core clk_bus} {
  if {[llength [get_clocks -quiet $clk]] > 0} {
    group_path -name $clk -to [get_clocks $clk]
    lappend lsn_groups $clk
  }
}

set rpt $::env(REPORTS_DIR)/synth_sta${sfx}.rpt
set corner WC

proc lsn_worst { group } {
  set worst ""
  foreach path_end [find_timing_paths -path_delay max -corner WC -path_group $group] {
    set worst [$path_end slack]
  }
  return $worst
}

set out [open $rpt w]
if {$sfx eq ""} {
  puts $out "$::env(DESIGN_NAME) timing before placement, corner $corner, setup, data pins only"
} else {
  puts $out [concat "$::env(DESIGN_NAME) timing before placement, corner $corner, setup," \
    "data pins only, $lsn_sdc"]
}
foreach group $lsn_groups {
  set slack [lsn_worst $group]
  if { $slack eq "" } {
    puts $out [format "%-9s worst slack: no path" $group]
  } else {
    puts $out [format "%-9s worst slack: %.1f ps" $group [sta::time_sta_ui $slack]]
  }
}
puts $out [format "setup endpoints violating: %d" [sta::endpoint_violation_count max]]

# Crossings, where both clocks exist: the paths from one clock to the other,
# which syn/lsn_cdc.sdc bounds with a maximum delay. Per direction: the
# endpoints, how many of them carry the bound (a path-delay end; any other end
# is a crossing path without it), and the worst slack; the worst paths in full
# are appended below, every endpoint goes to synth_sta<suffix>_cdc.rpt. A
# direction without a bounded endpoint (a clock group or false path left in
# place hides them all) or a crossing endpoint without the bound fails the
# script after the reports are written.
set lsn_cdc_dirs {}
if {[llength $lsn_groups] == 2} {
  set lsn_cdc_dirs {{clk_core clk_bus} {clk_bus clk_core}}
}
set lsn_cdc_bad {}
foreach dir $lsn_cdc_dirs {
  lassign $dir from to
  set n 0
  set nb 0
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
  }
  if {$n == 0} {
    puts $out [format "crossing %s -> %s: no path" $from $to]
    lappend lsn_cdc_bad "$from -> $to: no path"
    continue
  }
  puts $out [format "crossing %s -> %s: %d endpoints, %d bounded, worst slack %.1f ps" \
    $from $to $n $nb $worst]
  if {$nb != $n} {
    lappend lsn_cdc_bad "$from -> $to: [expr {$n - $nb}] endpoints without the bound"
  }
}
close $out

puts "report: $rpt"
set fmt_fields {input_pins fanout cap slew}
sta::redirect_file_append_begin $rpt
report_tns -digits 1
report_worst_slack -max -digits 1
foreach group $lsn_groups {
  report_checks -path_delay max -corner $corner -path_group $group -group_path_count 10 \
    -endpoint_path_count 1 -format end -digits 1
}
foreach group $lsn_groups {
  report_checks -path_delay max -corner $corner -path_group $group -group_path_count 10 \
    -endpoint_path_count 1 -fields $fmt_fields -digits 1
}
foreach dir $lsn_cdc_dirs {
  lassign $dir from to
  puts "Crossing paths $from -> $to, the 5 worst endpoints"
  report_checks -path_delay max -corner $corner -from [get_clocks $from] -to [get_clocks $to] \
    -group_path_count 5 -endpoint_path_count 1 -fields $fmt_fields -digits 1
}
sta::redirect_file_end
# Endpoints with negative slack, one line each (for per-unit counts).
sta::redirect_file_begin $::env(REPORTS_DIR)/synth_sta${sfx}_violators.rpt
report_checks -path_delay max -corner $corner -group_path_count 100000 -endpoint_path_count 1 \
  -slack_max 0 -format end -digits 1
sta::redirect_file_end
# Every crossing endpoint, one line each, by direction.
if {[llength $lsn_cdc_dirs]} {
  sta::redirect_file_begin $::env(REPORTS_DIR)/synth_sta${sfx}_cdc.rpt
  foreach dir $lsn_cdc_dirs {
    lassign $dir from to
    puts "Crossing endpoints $from -> $to"
    report_checks -path_delay max -corner $corner -from [get_clocks $from] -to [get_clocks $to] \
      -group_path_count 1000000 -endpoint_path_count 1 -format end -digits 1
  }
  sta::redirect_file_end
}

# Second view: the same checks without the paths that start on a reset
# synchronizer and run through its output net. Before placement that net is
# one unbuffered net with thousands of loads, so its delay says nothing about
# the logic behind it; the paths are timed, buffered, after placement. This
# false path is set here only, for this report: it is not a constraint.
set rst_nets [get_nets -quiet {rst_core_sync_n rst_bus_sync_n}]
set_false_path -through $rst_nets
set rpt2 $::env(REPORTS_DIR)/synth_sta${sfx}_norst.rpt
set out [open $rpt2 w]
puts $out "$::env(DESIGN_NAME) timing before placement, corner $corner, setup, data pins only,"
puts $out "without paths through the reset synchronizer outputs ([llength $rst_nets] nets)"
foreach group $lsn_groups {
  set slack [lsn_worst $group]
  if { $slack eq "" } {
    puts $out [format "%-9s worst slack: no path" $group]
  } else {
    puts $out [format "%-9s worst slack: %.1f ps" $group [sta::time_sta_ui $slack]]
  }
}
puts $out [format "setup endpoints violating: %d" [sta::endpoint_violation_count max]]
close $out
sta::redirect_file_append_begin $rpt2
report_tns -digits 1
foreach group $lsn_groups {
  report_checks -path_delay max -corner $corner -path_group $group -group_path_count 10 \
    -endpoint_path_count 1 -format end -digits 1
}
report_checks -path_delay max -corner $corner -path_group clk_core -group_path_count 10 \
  -endpoint_path_count 1 -fields $fmt_fields -digits 1
sta::redirect_file_end
sta::redirect_file_begin $::env(REPORTS_DIR)/synth_sta${sfx}_norst_violators.rpt
report_checks -path_delay max -corner $corner -group_path_count 100000 -endpoint_path_count 1 \
  -slack_max 0 -format end -digits 1
sta::redirect_file_end
if {[llength $lsn_cdc_bad]} {
  error "sta_synth.tcl: crossing check failed: [join $lsn_cdc_bad {; }]"
}
