# Bounds of the clock-domain crossings (integration page, Clock-domain
# crossings), read by every constraint set that has both clocks: syn/lsn_npu.sdc,
# syn/lsn_unit.sdc (the bus partition alone) and syn/lsn_part_bus.sdc (its
# layout). It expects the clocks clk_core (2.0 ns) and clk_bus (2.5 ns) to
# exist and no set_clock_groups between them: a clock group, like a false path,
# would take precedence over the bounds below and leave the crossings untimed.
#
# The crossing paths are the Gray pointers of the five asynchronous FIFOs into
# their synchronizers, the FIFO storage read across the domain (the AR, AW and W
# storage, core flops, through the bus-side read select to the m_axi_ar*, aw*
# and w* outputs; the R and B storage, bus flops, through the core-side read
# select into the core), the APB hold flops into the core's copy and the core's
# response flops into the bus side, and the toggles and levels into their
# two-flop synchronizers.
set lsn_cdc_bound 2000

# Reason: a Gray pointer is safe only while its bits reach the synchronizer
# with a skew below one period of the writing clock (else the reader can take
# a pointer value that never existed), and the storage word and the APB payload
# are read one to two destination periods after the pointer or toggle that
# announces them. 2.0 ns is the smaller of the two periods, so the bound is at
# most one period of the launching and of the capturing clock in both
# directions. -ignore_clock_latency: the bound is on the data path from the
# launching flop's clock pin; the two clock trees have no phase relation, so
# their insertion delays are not part of it.
set_max_delay -ignore_clock_latency $lsn_cdc_bound -from [get_clocks clk_core] \
  -to [get_clocks clk_bus]
set_max_delay -ignore_clock_latency $lsn_cdc_bound -from [get_clocks clk_bus] \
  -to [get_clocks clk_core]

# Reason: the clocks are asynchronous, so a hold check between them compares
# edges with no fixed relation and has no meaning; the synchronizers resolve the
# sampling and the protocols (Gray code, payload held until the toggle has
# crossed) make any sampled value a valid one.
set_false_path -hold -from [get_clocks clk_core] -to [get_clocks clk_bus]
set_false_path -hold -from [get_clocks clk_bus] -to [get_clocks clk_core]

# qactive (Q-channel page) is the OR of a core-domain flop and the APB
# crossing's bus-domain activity flop, and the constraint sets that have the
# port time each source against the output budget of its own clock (an output
# delay on each clock): those budgets bound each source's path to the pin, as
# the SoC's Q-channel controller, on a clock of its own, synchronizes the pin.
# Reason for these false paths: the view of a source against the other clock's
# output delay is no transfer between the clocks (no flop of the block captures
# qactive), so the crossing bound above does not apply to it. Its hold checks
# between the clocks are already false by the two lines above.
if {[llength [get_ports -quiet qactive]]} {
  set_false_path -setup -from [get_clocks clk_core] -through [get_ports qactive] \
    -to [get_clocks clk_bus]
  set_false_path -setup -from [get_clocks clk_bus] -through [get_ports qactive] \
    -to [get_clocks clk_core]
}
