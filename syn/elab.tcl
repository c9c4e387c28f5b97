# Yosys elaboration check of one configuration and top module.
# Environment: LSN_CFG (fc or dm), LSN_TOP (top module).
# Fails on an unintended latch (any latch outside lsn_clk_gate), a combinational
# loop, an undriven net or a multiply driven net.
# With LSN_BND_DIR set and the top a partition wrapper of syn/bnd_check.tcl's
# list, the registered-boundary check of that wrapper follows, on the design
# read here (saved before the checks and loaded again), so that it takes no read
# of its own (syn/bnd_check.tcl, its header).
set cfg $::env(LSN_CFG)
set top $::env(LSN_TOP)
set bnd 0
if {[info exists ::env(LSN_BND_DIR)]} {
  set lsn_bnd_list_only 1
  source [file join [file dirname [info script]] bnd_check.tcl]
  unset lsn_bnd_list_only
  set bnd [expr {[lsearch -exact $bnd_wrappers $top] >= 0}]
}
yosys read_slang --single-unit -f rtl/lsn_${cfg}.f --top $top
if {$bnd} {
  yosys design -save lsn_elab_read
}
yosys hierarchy -check -top $top
yosys proc
yosys opt_clean
# Latches: the clock-gate model is the only cell that may hold one (read_slang
# flattens, so the clock-gate latches are told apart by their source file).
yosys select -assert-none */t:\$dlatch */t:\$adlatch */t:\$dlatchsr %u %u */a:src=*lsn_clk_gate.v* %d
yosys flatten
yosys opt_clean
yosys check -assert
yosys log "elab ok: $top ($cfg)"
if {$bnd} {
  yosys design -load lsn_elab_read
  set lsn_bnd_read_top $top
  source [file join [file dirname [info script]] bnd_check.tcl]
}
