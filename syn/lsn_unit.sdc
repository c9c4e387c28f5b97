# Constraints of one unit synthesized alone (make synth-unit), in the style of
# syn/lsn_npu.sdc: the unit's clock port clk at the core period, 30% of the
# period as input delay on every other input and as output delay on every
# output (the rest of the block around the unit), the reset port rst_n a false
# path (timed after placement, as in the block).
#
# A unit with a clk_bus port as well (the host side's bus partition,
# lsn_part_bus) has the bus clock on it at the bus period, asynchronous to
# clk_core, and the crossing bounds of syn/lsn_cdc.sdc (read as in
# syn/lsn_npu.sdc: beside this file, or LSN_CDC_SDC for the flow's copy). Its
# bus domain ports (the AXI and APB ports and irq: the same names as the bus
# class of syn/lsn_part.sdc) take 30% of the bus period on clk_bus instead, and
# rst_bus_n is a false path like rst_n. Without clk_bus the bus-domain logic
# would be unclocked and its paths not timed at all.
set core_period 2000
set bus_period  2500
create_clock -name clk_core -period $core_period [get_ports clk]
set lsn_bus_clk [llength [get_ports -quiet clk_bus]]
if {$lsn_bus_clk} {
  create_clock -name clk_bus -period $bus_period [get_ports clk_bus]
  if {[info exists ::env(LSN_CDC_SDC)] && $::env(LSN_CDC_SDC) ne ""} {
    source $::env(LSN_CDC_SDC)
  } else {
    source [file join [file dirname [info script]] lsn_cdc.sdc]
  }
}
set lsn_bus_pat {m_axi_* s_apb_* irq}

proc lsn_unit_is_bus {name} {
  global lsn_bus_clk lsn_bus_pat
  if {!$lsn_bus_clk} {
    return 0
  }
  foreach pat $lsn_bus_pat {
    if {[string match $pat $name]} {
      return 1
    }
  }
  return 0
}

set lsn_unit_inputs {}
set lsn_unit_outputs {}
set lsn_bus_inputs {}
set lsn_bus_outputs {}
foreach lsn_port [all_inputs] {
  set lsn_name [get_name $lsn_port]
  if {[lsearch -exact {clk rst_n clk_bus rst_bus_n} $lsn_name] >= 0} {
    continue
  }
  if {[lsn_unit_is_bus $lsn_name]} {
    lappend lsn_bus_inputs $lsn_port
  } else {
    lappend lsn_unit_inputs $lsn_port
  }
}
foreach lsn_port [all_outputs] {
  if {[lsn_unit_is_bus [get_name $lsn_port]]} {
    lappend lsn_bus_outputs $lsn_port
  } else {
    lappend lsn_unit_outputs $lsn_port
  }
}
set_input_delay [expr 0.3 * $core_period] -clock clk_core $lsn_unit_inputs
set_output_delay [expr 0.3 * $core_period] -clock clk_core $lsn_unit_outputs
set_false_path -from [get_ports rst_n]
if {$lsn_bus_clk} {
  set_input_delay [expr 0.3 * $bus_period] -clock clk_bus $lsn_bus_inputs
  set_output_delay [expr 0.3 * $bus_period] -clock clk_bus $lsn_bus_outputs
  set_false_path -from [get_ports rst_bus_n]
}
# qactive (the bus partition's and the host side's) is the OR of a core flop and
# a bus flop (Q-channel page): its bus source takes 30% of the bus period on
# clk_bus as well, -add_delay keeping the core budget above; the false paths of
# each source's view against the other clock are in syn/lsn_cdc.sdc.
if {$lsn_bus_clk && [llength [get_ports -quiet qactive]]} {
  set_output_delay [expr 0.3 * $bus_period] -clock clk_bus -add_delay [get_ports qactive]
}
