// ----------------------------------------------------------------------------
// lsn_bnd_defs.vh: shared localparams of the partition boundaries.
//
// Include inside a module body after lsn_defs.vh (lsn_defs.vh is the
// configuration's; this file adds the constants of the finer partition cut,
// partitions page). No include guard: localparams are module-scoped.
// One section per part of the block.
// ----------------------------------------------------------------------------

// ---------------------------------------------------------------- input side
// Partitions page, Input side: pixel memory, row FSMs and allocator.
localparam integer LSN_BND_FSM_LAT  = 1;  // IDP control <-> row-FSM partitions, cycles each way
localparam integer LSN_BND_PX_DEPTH = 5;  // pixel FIFO per row FSM in lsn_part_pmem (credits)
localparam integer LSN_BND_WQ_DEPTH = 6;  // unpacker write queue in lsn_part_pmem (credits)
