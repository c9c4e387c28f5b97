# Timing constraints of one partition laid out alone (make pnr). Units: the
# platform's (picoseconds). Budgets and their reasons: partitions page,
# section Layout budgets.
#
# Clocks: every partition has the core clock port clk (2.0 ns); the host-side
# partition also has clk_bus (2.5 ns), asynchronous to it (every crossing is
# a common cell, as in syn/lsn_npu.sdc).
set core_period 2000
set bus_period  2500
create_clock -name clk_core -period $core_period [get_ports clk]
set lsn_bus_clk [llength [get_ports -quiet clk_bus]]
if {$lsn_bus_clk} {
  create_clock -name clk_bus -period $bus_period [get_ports clk_bus]
}

# Port classes. Bus domain: the AXI and APB ports and irq of the host side.
# MBIST raw read data: the MAC group's mbist_rdata leaves the kernel-bank
# macros through the read-select gates (no flop, so that the MBIST read
# latency is kept) and the slice controller's grp_mbist_rdata only ORs it
# into a flop, so the core budget is split the other way on these ports.
set lsn_clk_ports [get_ports -quiet {clk clk_bus}]
set lsn_bus_pat   {m_axi_* s_apb_* irq rst_bus_n}
set lsn_mb_out    [get_ports -quiet -filter "direction == output" {mbist_rdata*}]
set lsn_mb_in     [get_ports -quiet -filter "direction == input" {grp_mbist_rdata*}]
if {$::env(DESIGN_NAME) ne "lsn_part_macgrp"} {
  set lsn_mb_out {}
}

proc lsn_names {ports} {
  set names {}
  foreach p $ports {
    lappend names [get_name $p]
  }
  return $names
}
set lsn_skip [concat [lsn_names $lsn_clk_ports] [lsn_names $lsn_mb_out] [lsn_names $lsn_mb_in]]

proc lsn_is_bus {name} {
  global lsn_bus_pat
  foreach pat $lsn_bus_pat {
    if {[string match $pat $name]} {
      return 1
    }
  }
  return 0
}

# Budgets, fractions of the period of the port's clock:
#   input  max 0.40: the sending partition's output (0.30) and 0.10 of wire
#          between the partitions; min 0.05
#   output max 0.70: the port settles within 0.30 of the clock edge (a flop
#          and the port's drivers); min -0.05: it holds 0.05 after the edge
#   MBIST raw data: output max 0.40 (settles within 0.60), input max 0.70
set lsn_core_in  {}
set lsn_core_out {}
set lsn_bus_in   {}
set lsn_bus_out  {}
foreach p [all_inputs] {
  set n [get_name $p]
  if {[lsearch -exact $lsn_skip $n] >= 0} {
    continue
  }
  if {$lsn_bus_clk && [lsn_is_bus $n]} {
    lappend lsn_bus_in $p
  } else {
    lappend lsn_core_in $p
  }
}
foreach p [all_outputs] {
  set n [get_name $p]
  if {[lsearch -exact $lsn_skip $n] >= 0} {
    continue
  }
  if {$lsn_bus_clk && [lsn_is_bus $n]} {
    lappend lsn_bus_out $p
  } else {
    lappend lsn_core_out $p
  }
}

# Reference flops. The budgets count from the clock edge at the flops on
# either side of a port, not at the partition's clock port (partitions page,
# Layout budgets): every port delay is referred with -reference_pin to the
# clock pin of one flop of the partition on the port's clock, so a port's
# arrival and required times move with that pin's clock arrival. While the
# clocks are ideal that arrival is the ideal edge, as at every flop; once
# they are propagated it is the flop's clock-tree delay at the corner being
# timed (WC for the WC checks, BC for the BC checks), which in the assembled
# block the flop on the other side of the boundary has too, so sender's and
# receiver's trees cancel at each corner. The flop is one that launches an
# output port of the clock's class, on the clock net (the free clock or a
# gated clock) that launches the most of those ports, so that it has the
# clock-tree delay of most port flops: the launching flop of the first such
# port by name. Without an output port of the class: the first flop of the
# clock by name.
proc lsn_ref_pin {clk outs} {
  set regs {}
  foreach pin [all_registers -clock_pins -clock [get_clocks $clk]] {
    lappend regs [get_full_name $pin]
  }
  if {![llength $regs]} {
    error "lsn_part.sdc: no flop on clock $clk"
  }
  # first launching flop (by name) of each output port, and its clock net
  set byname {}
  foreach p $outs {
    lappend byname [list [get_name $p] $p]
  }
  set first {}
  array set count {}
  foreach np [lsort -index 0 $byname] {
    set starts {}
    foreach pin [get_fanin -to [lindex $np 1] -flat -startpoints_only] {
      set n [get_full_name $pin]
      if {[lsearch -exact $regs $n] >= 0} {
        lappend starts $n
      }
    }
    if {![llength $starts]} {
      continue
    }
    set n [lindex [lsort $starts] 0]
    set net [get_full_name [get_nets -of_objects [get_pins $n]]]
    if {![info exists count($net)]} {
      set count($net) 0
      lappend first [list $net $n]
    }
    incr count($net)
  }
  if {![llength $first]} {
    return [get_pins [lindex [lsort $regs] 0]]
  }
  set best [lindex $first 0]
  foreach nf $first {
    if {$count([lindex $nf 0]) > $count([lindex $best 0])} {
      set best $nf
    }
  }
  return [get_pins [lindex $best 1]]
}
set lsn_ref_core [lsn_ref_pin clk_core $lsn_core_out]
puts "lsn_part.sdc: core ports referred to [get_full_name $lsn_ref_core]"
if {$lsn_bus_clk} {
  set lsn_ref_bus [lsn_ref_pin clk_bus $lsn_bus_out]
  puts "lsn_part.sdc: bus ports referred to [get_full_name $lsn_ref_bus]"
  set_clock_groups -asynchronous -group [get_clocks clk_core] -group [get_clocks clk_bus]
}

proc lsn_io {clk ref period in out} {
  if {[llength $in]} {
    set_input_delay -max [expr 0.40 * $period] -clock $clk -reference_pin $ref $in
    set_input_delay -min [expr 0.05 * $period] -clock $clk -reference_pin $ref $in
  }
  if {[llength $out]} {
    set_output_delay -max [expr 0.70 * $period] -clock $clk -reference_pin $ref $out
    set_output_delay -min [expr -0.05 * $period] -clock $clk -reference_pin $ref $out
  }
}
lsn_io clk_core $lsn_ref_core $core_period $lsn_core_in $lsn_core_out
if {$lsn_bus_clk} {
  lsn_io clk_bus $lsn_ref_bus $bus_period $lsn_bus_in $lsn_bus_out
}
if {[llength $lsn_mb_out]} {
  set_output_delay -max [expr 0.40 * $core_period] -clock clk_core -reference_pin $lsn_ref_core \
    $lsn_mb_out
  set_output_delay -min [expr -0.05 * $core_period] -clock clk_core -reference_pin $lsn_ref_core \
    $lsn_mb_out
}
if {[llength $lsn_mb_in]} {
  set_input_delay -max [expr 0.70 * $core_period] -clock clk_core -reference_pin $lsn_ref_core \
    $lsn_mb_in
  set_input_delay -min [expr 0.05 * $core_period] -clock clk_core -reference_pin $lsn_ref_core \
    $lsn_mb_in
}

# Every input is driven as by a partition's port driver.
set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y [concat $lsn_core_in $lsn_bus_in $lsn_mb_in]
