// ----------------------------------------------------------------------------
// lsn_test_pkg: the top-level tests of lsn_npu, one class per file, selected
// in tb_top by +test=<name>: directed, random, cover, abort, abort_load, reset, perf,
// mbist, drain_tmo, drain_release (lsn_test_drain_base holds the common part
// of these two and of watchdog), errors, inj_kbank, inj_par, inj_pre, resident,
// watchdog, qch, qch_stop, qch_irq, err_zstride; INT8: random_i8, cover_i8, err_i8, perf_i8;
// kernel path: kpath, kfmt and perf_kernel (lsn_test_kpath_base holds the
// kernel-pass probe and the common part of these three); the input side's
// pixel-FIFO boundary: px_flush (with the pixel-FIFO probe).
// ----------------------------------------------------------------------------
package lsn_test_pkg;
  import lsn_ref_pkg::*;
  import lsn_env_pkg::*;

  `include "lsn_test_base.svh"
  `include "lsn_test_directed.svh"
  `include "lsn_test_random.svh"
  `include "lsn_test_cover.svh"
  `include "lsn_test_abort.svh"
  `include "lsn_test_abort_load.svh"
  `include "lsn_test_reset.svh"
  `include "lsn_test_perf.svh"
  `include "lsn_test_mbist.svh"
  `include "lsn_test_drain_base.svh"
  `include "lsn_test_drain_tmo.svh"
  `include "lsn_test_drain_release.svh"
  `include "lsn_test_err_base.svh"
  `include "lsn_test_errors.svh"
  `include "lsn_test_inj_base.svh"
  `include "lsn_test_inj_once_kbank.svh"
  `include "lsn_test_inj_once_par.svh"
  `include "lsn_test_inj_pre_rewrite.svh"
  `include "lsn_test_resident.svh"
  `include "lsn_test_watchdog.svh"
  `include "lsn_test_qch.svh"
  `include "lsn_test_qch_stop.svh"
  `include "lsn_test_qch_irq.svh"
  `include "lsn_test_random_i8.svh"
  `include "lsn_test_cover_i8.svh"
  `include "lsn_test_err_i8.svh"
  `include "lsn_test_err_zstride.svh"
  `include "lsn_test_perf_i8.svh"
  `include "lsn_test_kpath_base.svh"
  `include "lsn_test_kpath.svh"
  `include "lsn_test_kfmt.svh"
  `include "lsn_test_perf_kernel.svh"
  `include "lsn_test_px_flush.svh"
endpackage
