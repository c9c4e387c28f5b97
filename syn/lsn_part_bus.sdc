# Timing constraints of the bus partition lsn_part_bus laid out alone (make
# pnr; its line of syn/pnr_parts.txt names this file as SDC_FILE), the only
# partition with both clocks. Units: the platform's (picoseconds).
#
# The clocks, port budgets, reference flops and input drive of every partition,
# syn/lsn_part.sdc (partitions page, Layout budgets), with its asynchronous
# clock group replaced by the crossing bounds of syn/lsn_cdc.sdc: a clock group
# would take precedence over the bounds and leave the crossings untimed.
#
# The flow reads a copy of this file in its results folder, so the two files are
# found through LSN_PART_SDC and LSN_CDC_SDC (absolute paths, set by the same
# line of syn/pnr_parts.txt through syn/pnr_report.py --settings); without them
# (a tool reading this file in syn/) they are read from beside it.
proc lsn_bus_sdc_file {var name} {
  if {[info exists ::env($var)] && $::env($var) ne ""} {
    return $::env($var)
  }
  return [file join [file dirname [info script]] $name]
}
set lsn_bus_cdc_file [lsn_bus_sdc_file LSN_CDC_SDC lsn_cdc.sdc]
source [lsn_bus_sdc_file LSN_PART_SDC lsn_part.sdc]
if {!$lsn_bus_clk} {
  error "lsn_part_bus.sdc: $::env(DESIGN_NAME) has no clk_bus port"
}

# syn/lsn_part.sdc sets one clock group, without a name; OpenSTA names an unnamed
# group group<n>, counting from 1 in the design, and ignores an unknown name
# without a message. Whether the group is gone is checked by the crossing
# reports (syn/sta_synth.tcl, syn/pnr_cdc.tcl): with the group in place no path
# between two flops of different clocks is found, and they fail.
unset_clock_groups -asynchronous -name group1
source $lsn_bus_cdc_file

# qactive is the OR of a core flop and the APB crossing's bus-domain activity
# flop (Q-channel page). syn/lsn_part.sdc gives it the core class's budget for
# its core source; its bus source takes the bus class's output budget on
# clk_bus as well (-add_delay keeps both), referred to the bus reference flop.
# syn/lsn_cdc.sdc sets each source's view against the other clock false.
set_output_delay -max [expr 0.70 * $bus_period] -clock clk_bus -reference_pin $lsn_ref_bus \
  -add_delay [get_ports qactive]
set_output_delay -min [expr -0.05 * $bus_period] -clock clk_bus -reference_pin $lsn_ref_bus \
  -add_delay [get_ports qactive]
