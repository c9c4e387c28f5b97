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

// ---------------------------------------------------------------- host side
// Partitions page, Host side: the links between the bus, sequencer, read DMA
// and write DMA partitions. Each link vector is the concatenation of its
// fields, most significant first, in the order given; sender and receiver
// write the same concatenation.
// AXI channel payloads (core side): AR and AW {id, addr, len[3:0]}; R {id,
// data, resp, last}; W {data, strb, last}; B {id, resp}
localparam integer LSN_HB_AX_W    = LSN_AXI_IDW + 40 + 4;
localparam integer LSN_HB_R_W     = LSN_AXI_IDW + LSN_AXI_DW + 2 + 1;
localparam integer LSN_HB_W_W     = LSN_AXI_DW + LSN_AXI_DW / 8 + 1;
localparam integer LSN_HB_B_W     = LSN_AXI_IDW + 2;
// register block -> sequencer: {drain_limit, qch_hold, sw_abort,
// job_head[39:7], job_push}
localparam integer LSN_HB_CMD_W   = 32 + 1 + 1 + 33 + 1;
// sequencer -> register block and safety: {layer_active, units_idle,
// irq_error_ev, irq_abort_ev, irq_chain_ev, irq_layer_ev, seq_drain_tmo,
// seq_chain_active, seq_busy, job_count[2:0], job_full}
localparam integer LSN_HB_STAT_W  = 10 + 3;
// sequencer -> register block: {last_kernel_crc, last_out_crc,
// last_out_bytes, last_desc[39:0], last_status, last_ev}
localparam integer LSN_HB_LAST_W  = 32 + 32 + 32 + 40 + 32 + 1;
// sequencer -> safety: {desc_par_addr, desc_par_ev, desc_err_addr,
// desc_err_ev}
localparam integer LSN_HB_SQERR_W = 2 * 41;
// read DMA -> safety: {rob_err_addr, rob_ue_ev, rob_ce_ev, tmo_addr, tmo_ev,
// rerr_addr, rerr_ev, rd_beat}
localparam integer LSN_HB_RDERR_W = 40 + 2 + 41 + 41 + 1;
// write DMA -> safety (and bound_ev to the sequencer): {wbuf_err_addr[5:0],
// wbuf_ue_ev, wbuf_ce_ev, bound_addr, bound_ev, tmo_addr, tmo_ev, berr_addr,
// berr_ev, wr_beat}
localparam integer LSN_HB_WRERR_W = 6 + 2 + 41 + 41 + 41 + 1;
localparam integer LSN_HB_WRERR_BOUND = 1 + 41 + 41;  // bit of bound_ev
// sequencer -> read DMA: {kp_kbytes, kp_koff, kp_start, pass_start, flush}
localparam integer LSN_HB_RDCTL_W = 32 + 32 + 3;
// sequencer -> write DMA: {pass_start, layer_start, flush}
localparam integer LSN_HB_WRCTL_W = 3;
// write DMA -> sequencer: {wd_out_crc, wd_out_bytes, wdma_idle,
// wd_pass_done, wb_done}
localparam integer LSN_HB_WDST_W  = 32 + 32 + 3;
// descriptor beat, read DMA -> sequencer: {err, last, data}
localparam integer LSN_HB_DSC_W   = LSN_AXI_DW + 2;
// write-back, sequencer -> write DMA: {addr[39:7], data[127:16], data[7:0]}
// (address bits 6:0 are LSN_DO_WB_STATUS, data bits 15:8 zero)
localparam integer LSN_HB_WB_W    = 33 + 112 + 8;
// MBIST bus copy: {wdata, we, addr, id, en}
localparam integer LSN_HB_MB_W    = LSN_MB_DW + 1 + LSN_MB_AW + LSN_MB_ID_W + 1;
// safety -> sequencer, read DMA, write DMA: injection requests {wbuf[1:0],
// rob[1:0], desc}; their done pulses back {wbuf, rob, desc}
localparam integer LSN_HB_INJ_DESC = 0;
localparam integer LSN_HB_INJ_ROB  = 1;
localparam integer LSN_HB_INJ_WBUF = 3;
localparam integer LSN_HB_INJ_W    = 5;

// ---------------------------------------------------------------- read DMA
// Partitions page, Read DMA: request side, response side and staging side.
// The request side's lease per group is the staging side's region per group.
localparam integer LSN_RD_LEASE     = 256;  // staging beats per input group
localparam integer LSN_RD_HBR_ROW_W = 11;   // head-buffer RAM row: 8 groups x LSN_RD_LEASE

