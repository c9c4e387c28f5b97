# Timing constraints of lsn_npu (both configurations), the file handed to the
# integrator (integration page, Timing constraints). Units: the platform's
# (ASAP7 libraries: picoseconds, femtofarads).
#
# Clocks: core 2.0 ns (500 MHz), bus 2.5 ns (400 MHz), asynchronous to each other.
set core_period 2000
set bus_period  2500
create_clock -name clk_core -period $core_period [get_ports clk_core]
create_clock -name clk_bus  -period $bus_period  [get_ports clk_bus]

# Crossings: no clock groups; syn/lsn_cdc.sdc bounds every path between the two
# clocks (its reasons there). It is read from beside this file, or from
# LSN_CDC_SDC where a tool reads a copy of this file elsewhere (the stock flow
# reads its copy in the results folder; the Makefile sets LSN_CDC_SDC).
if {[info exists ::env(LSN_CDC_SDC)] && $::env(LSN_CDC_SDC) ne ""} {
  source $::env(LSN_CDC_SDC)
} else {
  source [file join [file dirname [info script]] lsn_cdc.sdc]
}

# Port delays, fractions of the period of the port's clock (the same budgets as
# the partitions' layout on the min side, and within them on the max side:
# partitions page, Layout budgets):
#   input  max 0.30: the SoC's flop and its wire to the port take up to 0.30
#          of the period; min 0.05: an input changes no earlier than 0.05 of
#          the period after the edge, which the SoC's launching flop and wire
#          must provide (the partition holding the port was laid out against
#          the same 0.05)
#   output max 0.30: the SoC's wire from the port and its flop's setup take
#          0.30, so an output settles within 0.70 (the partitions' outputs
#          settle within 0.30); min -0.05: an output holds 0.05 of the period
#          after the edge, for a SoC flop at the port with that much hold
#          time and clock skew
# Bus class: the AXI and APB ports and irq, on clk_bus. Core class: the
# Q-channel (qactive also in the bus class, below), the faults and the MBIST
# port, on clk_core (qreq_n is
# asynchronous and enters a synchronizer; it takes the core budgets so that its
# wire to the synchronizer stays short).
set bus_in   [get_ports -filter "direction == input" {m_axi_* s_apb_*}]
set bus_out  [get_ports -filter "direction == output" {m_axi_* s_apb_* irq}]
set core_in  [get_ports {qreq_n mbist_en mbist_id* mbist_addr* mbist_we mbist_wdata*}]
set core_out [get_ports {fault_ce fault_ue qaccept_n qdeny qactive mbist_rdata*}]
set_input_delay  -max [expr 0.30 * $bus_period]   -clock clk_bus  $bus_in
set_input_delay  -min [expr 0.05 * $bus_period]   -clock clk_bus  $bus_in
set_output_delay -max [expr 0.30 * $bus_period]   -clock clk_bus  $bus_out
set_output_delay -min [expr -0.05 * $bus_period]  -clock clk_bus  $bus_out
set_input_delay  -max [expr 0.30 * $core_period]  -clock clk_core $core_in
set_input_delay  -min [expr 0.05 * $core_period]  -clock clk_core $core_in
set_output_delay -max [expr 0.30 * $core_period]  -clock clk_core $core_out
set_output_delay -min [expr -0.05 * $core_period] -clock clk_core $core_out

# qactive leaves from logic of both clocks: the OR of a core flop and the APB
# crossing's bus-domain activity flop (Q-channel page), so that an APB request
# raises it with clk_core stopped. It keeps the core class above for its core
# source and takes the bus class's output budget on clk_bus as well for its bus
# source (-add_delay keeps both); syn/lsn_cdc.sdc gives the reason why each
# source's view against the other clock is a false path.
set_output_delay -max [expr 0.30 * $bus_period]  -clock clk_bus -add_delay [get_ports qactive]
set_output_delay -min [expr -0.05 * $bus_period] -clock clk_bus -add_delay [get_ports qactive]

# Drive and load. Every input is driven as by a BUFx4 (the partitions' input
# drive), a SoC interconnect buffer at the port. Every output drives 5 fF: the
# input pin of such a buffer (0.5 fF) and about 25 um of wire at the
# platform's 0.17 fF/um, the SoC's register slice placed beside the block.
set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y [concat $bus_in $core_in \
  [get_ports {scan_en scan_mode rst_core_n rst_bus_n}]]
set_load 5 [concat $bus_out $core_out]

# Test ports and resets: scan_en, scan_mode and the resets are static during
# functional operation (reason for the false path: they change only in test
# mode or reset, and the reset synchronizers release resets synchronously).
set_false_path -from [get_ports {scan_en scan_mode rst_core_n rst_bus_n}]
