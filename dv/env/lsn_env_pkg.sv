// ----------------------------------------------------------------------------
// lsn_env_pkg: the top-level verification environment of lsn_npu, one class
// per file: lsn_layer_cfg, lsn_chain_seq, lsn_mem_builder (and
// lsn_wcomp_builder, its compressed-weight encoder), lsn_scoreboard,
// lsn_coverage, lsn_env. The LSN_* localparams come from lsn_ref_pkg (which
// includes lsn_defs.vh); this package adds the register map. Compile after
// the agent and model packages with +incdir for rtl/include, dv/model and
// dv/env.
// ----------------------------------------------------------------------------
package lsn_env_pkg;
  import lsn_ref_pkg::*;
  import lsn_apb_pkg::*;
  import lsn_axi_pkg::*;
  `include "lsn_regmap.vh"

  typedef lsn_axi_mem#(LSN_AXI_DW, LSN_AXI_IDW, LSN_AXI_AW) lsn_env_axi_mem_t;

  `include "lsn_layer_cfg.svh"
  `include "lsn_chain_seq.svh"
  `include "lsn_mem_builder.svh"
  `include "lsn_wcomp_builder.svh"
  `include "lsn_scoreboard.svh"
  `include "lsn_resident.svh"
  `include "lsn_coverage.svh"
  `include "lsn_env.svh"
endpackage
