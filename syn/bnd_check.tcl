# Registered partition boundaries: every output port bit of a partition wrapper
# is the output of a flip-flop, with wires only between the flop and the port
# (partitions page, Rule). The exempt ports are listed below with their reason.
# Environment: LSN_CFG (fc or dm); LSN_BND_DIR (folder for the selection lists
# written on the way); LSN_BND_TOPS (optional, the wrappers to check);
# LSN_BND_SKIP (optional, wrappers left to syn/elab.tcl, below).
# syn/elab.tcl sources this file after its own checks, with the design it read
# (read_slang of one top) loaded again and lsn_bnd_read_top set to that top: a
# wrapper of the list is then checked without a read of its own, as read_slang
# elaborates each --top apart (a read of the list with every wrapper as a --top
# gives each wrapper the same module as a read of that wrapper alone). make elab
# runs it so for every wrapper that is one of its tops and gives this file the
# others alone (LSN_BND_SKIP: the tops that syn/elab.tcl checks); with
# lsn_bnd_list_only set, it only sets bnd_wrappers, the list.
# Prints per wrapper the number of checked output bits and PASS, or each failing
# bit with its driver and FAIL; select -assert-none then fails the run. A tie,
# an input fed through, an undriven bit and any logic cell fail alike.
set cfg $::env(LSN_CFG)
set dir $::env(LSN_BND_DIR)
set tops {lsn_part_host lsn_part_bus lsn_part_seq lsn_part_rdma lsn_part_wdma
  lsn_part_input lsn_part_unpack lsn_part_pmem lsn_part_idp lsn_part_rowfsm lsn_part_alloc
  lsn_part_slice lsn_part_sctl lsn_part_macgrp}
# Read DMA (partitions page, Read DMA: request side, response side and staging side)
lappend tops lsn_part_rdma_req lsn_part_rdma_rsp lsn_part_rdma_stg
# PRE side (partitions page, PRE side)
lappend tops lsn_part_preside lsn_part_kload lsn_part_pcol lsn_part_pred lsn_part_pact
lappend tops lsn_part_penc
if {[info exists ::env(LSN_BND_TOPS)]} {
  set tops $::env(LSN_BND_TOPS)
}
set bnd_wrappers $tops
if {[info exists lsn_bnd_list_only]} {
  return
}
if {[info exists lsn_bnd_read_top]} {
  set tops [list $lsn_bnd_read_top]
} elseif {[info exists ::env(LSN_BND_SKIP)]} {
  set rest {}
  foreach top $tops {
    if {[lsearch -exact $::env(LSN_BND_SKIP) $top] < 0} {
      lappend rest $top
    }
  }
  set tops $rest
  if {[llength $tops] == 0} {
    puts "bnd_check $cfg: every wrapper is checked with its elaboration check"
    return
  }
}
# Wrapper, output port pattern, reason. Each entry must match a port.
set exempt {
  lsn_part_host m_axi_*   "AXI4 manager port of lsn_npu (integration page)"
  lsn_part_host s_apb_*   "APB4 target port of lsn_npu (integration page)"
  lsn_part_host irq       "interrupt port of lsn_npu (integration page)"
  lsn_part_host fault_ce  "fault port of lsn_npu (integration page)"
  lsn_part_host fault_ue  "fault port of lsn_npu (integration page)"
  lsn_part_host qaccept_n "Q-channel port of lsn_npu (integration page)"
  lsn_part_host qdeny     "Q-channel port of lsn_npu (integration page)"
  lsn_part_host qactive   "Q-channel port of lsn_npu (integration page)"
  lsn_part_bus m_axi_*    "AXI4 manager port of lsn_npu (integration page)"
  lsn_part_bus s_apb_*    "APB4 target port of lsn_npu (integration page)"
  lsn_part_bus irq        "interrupt port of lsn_npu (integration page)"
  lsn_part_bus fault_ce   "fault port of lsn_npu (integration page)"
  lsn_part_bus fault_ue   "fault port of lsn_npu (integration page)"
  lsn_part_bus qaccept_n  "Q-channel port of lsn_npu (integration page)"
  lsn_part_bus qdeny      "Q-channel port of lsn_npu (integration page)"
  lsn_part_bus qactive    "Q-channel port of lsn_npu (integration page)"
  lsn_part_macgrp mbist_rdata* "kernel-bank macro read data, registered in lsn_part_sctl (MBIST latency)"
}
# PRE side: raw RAM read data, registered in lsn_part_pact (MBIST latency)
lappend exempt lsn_part_pcol mbist_rdata* "column-buffer RAM read data, registered in lsn_part_pact (MBIST latency)"
lappend exempt lsn_part_kload mbist_rdata* "bias-file RAM read data, registered in lsn_part_pact (MBIST latency)"
# Read DMA: raw head-buffer RAM read data, registered in lsn_part_rdma_rsp
lappend exempt lsn_part_rdma_stg hbr_mbist_rdata* "head-buffer RAM read data, registered in lsn_part_rdma_rsp (MBIST latency)"
# Input side: raw tracker RAM read data, registered in lsn_part_pmem
lappend exempt lsn_part_idp trk_mbist_rdata* "tracker RAM read data, registered in lsn_part_pmem (MBIST latency)"
set ff_types {$dff $dffe $adff $adffe $aldff $aldffe $sdff $sdffe $sdffce $dffsr $dffsre}

# Names of the selected objects of a module, written by select -write.
proc sel_names {file args} {
  yosys select -write $file {*}$args
  set fh [open $file]
  set names {}
  foreach line [split [read $fh] "\n"] {
    if {$line ne ""} {
      lappend names [regsub {^[^/]*/} $line ""]
    }
  }
  close $fh
  return $names
}

proc bit_name {wire} {
  return [regsub {\((\d+)\)$} $wire {[\1]}]
}

set top_args {}
foreach top $tops {
  lappend top_args --top $top
}
if {![info exists lsn_bnd_read_top]} {
  yosys read_slang --single-unit -f rtl/lsn_${cfg}.f {*}$top_args
}
# Without a top attribute, flatten keeps every wrapper.
yosys setattr -mod -unset top *
yosys proc
yosys flatten
yosys memory_collect
# Only the logic near the outputs decides the check: keep the ports, the
# wires and port buffers ($buf) back from each output and three levels of
# cells behind them, and delete the rest. This only saves time: a bit that
# would fold to a wire only through deeper logic is reported, never passed.
set cone [list */o:*]
foreach level {1 2 3} {
  lappend cone %ci*:+\$buf\[A,Y\] %ci1 %ci1
}
yosys delete */c:* */w:* %u {*}$cone */x:* %u %d
# Arrays other than the RAM wrappers' behavioural arrays are flops (RAMs sit
# behind the technology wrappers): map them to flops, so that an element read
# at a constant index is a wire from its flop and any other read is logic.
yosys memory_map */t:\$mem_v2 */a:src=*/lsn_ram_1p_array.v:* */a:src=*/lsn_ram_1r1w_array.v:* %u %d
# Constant folding, and a flop that can only hold its reset value becomes that
# constant; no flop is merged or removed otherwise.
yosys opt_expr
yosys opt_dff -nodffe -nosdff
yosys opt_expr
yosys opt_clean -purge
foreach top $tops {
  yosys select -assert-mod-count 1 $top
}
# Cells that drive an output port (through wires) take the name of the wire
# they drive and their type, for the report.
yosys rename -wire */o:* %ci*:+\[_\] %ci1 */o:* %ci*:+\[_\] %d
# One wire per bit (port(i)), so a selection is exact to the bit, and a buffer
# for every connected bit (a tie, an input fed through, an alias), so that
# every driven bit has a driver cell.
yosys splitnets -ports -format ()
yosys insbuf

# Nets driven by a flop's Q, followed through wires and the inserted buffers.
set ff_sel {}
foreach t $ff_types {
  lappend ff_sel */t:$t
}
yosys select -set bnd_ff {*}$ff_sel {*}[lrepeat [expr {[llength $ff_types] - 1}] %u]
yosys select -set bnd_ok @bnd_ff %co*:+[join $ff_types ,]\[Q\]:+\$_BUF_\[A,Y\]

set failed {}
foreach top $tops {
  set out_all [sel_names $dir/$top.out $top/o:*]
  set chk_sel [list $top/o:*]
  foreach {mod pat why} $exempt {
    if {$mod ne $top} {
      continue
    }
    # An exemption that matches no port is stale: fail.
    if {[llength [sel_names $dir/$top.exempt $top/o:$pat]] == 0} {
      puts "bnd_check $cfg $top: exemption $pat matches no output port: FAIL"
    }
    yosys select -assert-min 1 $top/o:$pat
    lappend chk_sel $top/o:$pat %d
  }
  yosys select -assert-min 1 {*}$chk_sel
  set n_chk [llength [sel_names $dir/$top.chk {*}$chk_sel]]
  yosys select -set bnd_bad_$top {*}$chk_sel @bnd_ok %d
  set bad [sel_names $dir/$top.bad @bnd_bad_$top]
  if {[llength $bad] == 0} {
    puts "bnd_check $cfg $top: $n_chk output bits checked,\
      [expr {[llength $out_all] - $n_chk}] exempt: PASS"
    continue
  }
  # Report: keep only the failing bits' alias chains and driver cells.
  yosys select -set bnd_cone @bnd_bad_$top %ci*:+\$_BUF_\[A,Y\] %ci1
  yosys delete $top/c:* @bnd_cone %d $top/w:* @bnd_cone %d %u $top/x:* %d
  set lines {}
  foreach bit [lsort -dictionary $bad] {
    # The bit's alias chain: wires and inserted buffers back to its driver.
    yosys select -set bnd_chain $top/$bit %ci*:+\$_BUF_\[A,Y\]
    set chain [sel_names $dir/$top.chain @bnd_chain]
    set bufs [sel_names $dir/$top.buf @bnd_chain $top/t:\$_BUF_ %i]
    set drv [sel_names $dir/$top.drv @bnd_chain %ci1 @bnd_chain %d]
    set inp [sel_names $dir/$top.inp @bnd_chain $top/i:* %i]
    if {[llength $drv]} {
      set what "driven by"
      foreach c $drv {
        # Bit indices are left out of the name so that a run of bits groups.
        append what " [regsub -all {\[[0-9:]+\]} $c {}]"
        if {[rtlil::has_attr $top $c src]} {
          append what " ([rtlil::get_attr -string $top $c src])"
        }
      }
    } elseif {[llength $inp]} {
      set what "input [bit_name [lindex $inp 0]] fed through"
    } elseif {[llength $chain] == 2 * [llength $bufs]} {
      # The chain ends in a buffer with no input wire: a constant.
      set what "tied to a constant"
    } else {
      set what "undriven"
    }
    lappend lines [regsub {\(\d+\)$} $bit ""] [regsub {^.*\((\d+)\)$|^.*$} $bit {\1}] $what
  }
  # One line per run of consecutive bits of a port with the same driver.
  set run {}
  foreach {port idx what} [concat $lines {{} {} {}}] {
    lassign $run r_port r_lo r_hi r_what
    if {$run ne {} && $port eq $r_port && $what eq $r_what && $idx ne {} && $idx == $r_hi + 1} {
      set run [list $port $r_lo $idx $what]
      continue
    }
    if {$run ne {}} {
      set range [expr {$r_lo eq {} ? {} : $r_hi == $r_lo ? "\[$r_lo\]" : "\[$r_hi:$r_lo\]"}]
      puts "  $top.$r_port$range: $r_what"
    }
    set run [list $port $idx $idx $what]
  }
  puts "bnd_check $cfg $top: [llength $bad] of $n_chk output bits not driven by a flop: FAIL"
  lappend failed @bnd_bad_$top
}
if {[llength $failed]} {
  yosys select -assert-none {*}$failed {*}[lrepeat [expr {[llength $failed] - 1}] %u]
}
