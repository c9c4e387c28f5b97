// ----------------------------------------------------------------------------
// lsn_defs.vh: shared localparams of Lesath-NPU.
//
// Include inside a module body, after lsn_config.vh has been read (the .f
// files put rtl/include on the include path and read lsn_config.vh first).
// This file deliberately has no include guard: localparams are module-scoped,
// so every module that includes it gets its own copy.
//
// Contents: configuration-derived widths, stream format, layer descriptor,
// kernel blob, status codes, error sources, the layer and pass configuration
// buses that the sequencer broadcasts, MBIST bus and RAM identifiers.
// The register map is in lsn_regmap.vh (generated, see its header).
// ----------------------------------------------------------------------------

// ---------------------------------------------------------------- configuration
localparam integer LSN_CFG_ID        = `LSN_CFG_ID;
localparam integer LSN_C             = `LSN_NUM_SLICES;          // slices (controllers)
localparam integer LSN_MPS           = `LSN_MACS_PER_SLICE;      // MAC blocks per slice
localparam integer LSN_M             = LSN_C * LSN_MPS;          // MAC blocks
localparam integer LSN_C_W           = (LSN_C > 1) ? $clog2(LSN_C) : 1;
localparam integer LSN_M_W           = $clog2(LSN_M);
localparam integer LSN_PM_BANKS      = `LSN_PM_BANKS;
localparam integer LSN_PM_BANK_W     = $clog2(LSN_PM_BANKS);
localparam integer LSN_PM_LINES      = `LSN_PM_LINES;
localparam integer LSN_PM_LA_W       = $clog2(LSN_PM_LINES);     // line address
localparam integer LSN_PM_BLINES     = LSN_PM_LINES / LSN_PM_BANKS;
localparam integer LSN_PM_BA_W       = $clog2(LSN_PM_BLINES);    // address in a bank
localparam integer LSN_KB_WORDS      = `LSN_KB_WORDS;
localparam integer LSN_KB_AW         = $clog2(LSN_KB_WORDS);
localparam integer LSN_AXI_DW        = `LSN_AXI_DW;
localparam integer LSN_AXI_AW        = `LSN_AXI_AW;
localparam integer LSN_AXI_IDW       = `LSN_AXI_IDW;
localparam integer LSN_AXI_SW        = LSN_AXI_DW / 8;           // WSTRB width
localparam integer LSN_AXI_SIZE      = $clog2(LSN_AXI_SW);       // AxSIZE of a full beat
localparam integer LSN_BEAT_WORDS    = LSN_AXI_DW / 16;          // words per AXI beat
localparam integer LSN_BURST_MAX     = 16;                       // beats per burst
localparam integer LSN_OUTSTANDING   = 16;                       // bursts in flight per direction
localparam integer LSN_TRK_ROWS      = `LSN_TRK_ROWS;
localparam integer LSN_TRK_ROW_W     = $clog2(LSN_TRK_ROWS);
localparam integer LSN_MAX_GROUPS    = `LSN_MAX_GROUPS;
localparam integer LSN_GRP_W         = $clog2(LSN_MAX_GROUPS);
localparam integer LSN_NFSM          = 8;                        // row FSMs (kh+1 for 7x7)
localparam integer LSN_NFSM_W        = 3;
localparam integer LSN_IDP_SLOTS     = 4;                        // pixels per cycle on the pixel bus
localparam integer LSN_PRE_CREDITS   = 4;                        // PRE column buffers per slice

// ---------------------------------------------------------------- partition boundaries
// Partitions page of the documentation: every partition output comes from a flop.
localparam integer LSN_BND_CTL_LAT    = 1;   // control pulses, host side -> datapath partitions
localparam integer LSN_BND_DONE_LAT   = 4;   // seq samples pass-done levels from this cycle on
localparam integer LSN_BND_CLR_LEN    = 3;   // clear window of a boundary cell, cycles
localparam integer LSN_BND_GRP_DEPTH  = 4;   // group-stream receiver FIFO per group (credits)
localparam integer LSN_BND_LANE_DEPTH = 4;   // lane receiver FIFO per slice (credits)
// Copies of seq's flush, pass_start and layer_start flops, one per load group
// on the host side (partitions page, Control from the host side)
localparam integer LSN_CP_RDMA = 0;  // read DMA
localparam integer LSN_CP_WDMA = 1;  // write DMA
localparam integer LSN_CP_BND  = 2;  // host-side boundary cells (clear windows)
localparam integer LSN_CP_INP  = 3;  // copy flop of the input partition
localparam integer LSN_CP_PRE  = 4;  // copy flop of the PRE partition
localparam integer LSN_CP_SLC  = 5;  // copy flops of the slice partitions
localparam integer LSN_CP_NUM  = 6;
localparam integer LSN_MBIST_RD_LAT   = 4;   // MBIST port: read in cycle T, mbist_rdata in T+4
localparam integer LSN_MG_BLKS        = 2;   // MAC blocks (with kernel banks) per MAC-group partition
localparam integer LSN_MG_NUM         = LSN_MPS / LSN_MG_BLKS;  // MAC groups per slice
localparam integer LSN_MG_W           = $clog2(LSN_MG_NUM);     // MAC-group index width
// MAC-block hand-off: two accumulator sets (set 1 used in INT8 mode) x two output rows x int32
localparam integer LSN_HAND_SETS      = 2;
localparam integer LSN_HAND_W         = LSN_HAND_SETS * 2 * 32;

// ---------------------------------------------------------------- limits
localparam integer LSN_MAX_HW        = 512;   // rows and columns of a map
localparam integer LSN_MAX_K         = 7;     // kernel height and width
localparam integer LSN_MAX_CPG       = 128;   // channels per group
localparam integer LSN_MAX_NIN       = 1024;
localparam integer LSN_MAX_NOUT      = 1024;
localparam integer LSN_DIM_W         = 10;    // width of an (H-1), (W-1), (N-1) field
localparam integer LSN_CH_W          = 10;    // channel index 0..1023
localparam integer LSN_X_W           = 9;     // column index 0..511
localparam integer LSN_K_W           = 3;     // kernel size minus one, pads
localparam integer LSN_SLOT_W        = 3;     // accumulator ring index 0..kw-1

// ---------------------------------------------------------------- stream format
localparam integer LSN_WORD_W        = 16;    // segment or pixel value
localparam integer LSN_SEG_PIX       = 16;    // pixels covered by one segment
localparam integer LSN_LINE_W        = 128;   // pixel-memory line
localparam integer LSN_LINE_WORDS    = 8;
localparam integer LSN_SEGS_W        = 13;    // segments per row: up to 128*512/16

// ---------------------------------------------------------------- SEC-DED check bits
// Extended Hamming code: r bits with 2^r >= k + r + 1, plus one overall parity.
localparam integer LSN_ECC_W16       = 6;     // 16 data bits  -> 22-bit codeword
localparam integer LSN_ECC_W32       = 7;
localparam integer LSN_ECC_W64       = 8;
localparam integer LSN_ECC_W128      = 9;     // 128 data bits -> 137-bit codeword

// ---------------------------------------------------------------- layer descriptor
localparam integer LSN_DESC_BYTES    = 128;
localparam integer LSN_DESC_MAGIC    = 'h4C53;     // "LS"
localparam integer LSN_DESC_VERSION  = 'h01;
localparam integer LSN_DESC_VERSION2 = 'h02;       // a descriptor that uses INT8, WCOMP or KERNEL_BYTES
// byte offsets
localparam integer LSN_DO_NEXT       = 'h00;        // 64 bit
localparam integer LSN_DO_CTRL       = 'h08;
localparam integer LSN_DO_MAGIC      = 'h0C;
localparam integer LSN_DO_IN_BASE    = 'h10;        // 64 bit
localparam integer LSN_DO_IN_STRIDE  = 'h18;
localparam integer LSN_DO_IN_SHAPE   = 'h1C;
localparam integer LSN_DO_IN_GROUP   = 'h20;
localparam integer LSN_DO_KERNEL     = 'h24;
localparam integer LSN_DO_KBASE      = 'h28;        // 64 bit
localparam integer LSN_DO_OUT_BASE   = 'h30;        // 64 bit
localparam integer LSN_DO_OUT_STRIDE = 'h38;
localparam integer LSN_DO_OUT_CFG    = 'h3C;
localparam integer LSN_DO_KBYTES     = 'h40;        // KERNEL_BYTES (VERSION 0x02)
localparam integer LSN_DO_RSVD_FIRST = 'h44;        // 0x44..0x6B reserved, zero
localparam integer LSN_DO_DESC_CRC   = 'h6C;
localparam integer LSN_DO_WB_STATUS  = 'h70;        // written back by the block
localparam integer LSN_DO_WB_BYTES   = 'h74;
localparam integer LSN_DO_WB_OCRC    = 'h78;
localparam integer LSN_DO_WB_KCRC    = 'h7C;
localparam integer LSN_DESC_CRC_LEN  = 'h6C;        // CRC covers bytes 0x00..0x6B
// CTRL word bits
localparam integer LSN_DC_LAST       = 0;
localparam integer LSN_DC_IRQ        = 1;
localparam integer LSN_DC_RELU       = 2;
localparam integer LSN_DC_POOL       = 3;
localparam integer LSN_DC_POOL_CEIL  = 4;
localparam integer LSN_DC_CRC_CHECK  = 5;
localparam integer LSN_DC_NO_FENCE   = 6;
localparam integer LSN_DC_INT8       = 7;            // VERSION 0x02: 8-bit pixels and weights
localparam integer LSN_DC_WCOMP      = 8;            // VERSION 0x02: compressed kernel weights
localparam integer LSN_DC_RSVD_LSB   = 9;            // bits 15:9 reserved, zero
localparam integer LSN_DC_TAG_LSB    = 16;           // LAYER_TAG in 31:16
// MAGIC word: MAGIC 15:0, VERSION 23:16, 31:24 zero
localparam integer LSN_DM_VER_LSB    = 16;
// IN_SHAPE: H-1 9:0, W-1 19:10, NIN-1 29:20, 31:30 zero
localparam integer LSN_DS_H_LSB      = 0;
localparam integer LSN_DS_W_LSB      = 10;
localparam integer LSN_DS_NIN_LSB    = 20;
// IN_GROUP: CPG-1 6:0, 31:7 zero
// KERNEL: KH-1 2:0, KW-1 6:4, PAD_TOP 10:8, PAD_BOTTOM 14:12, PAD_LEFT 18:16,
//         PAD_RIGHT 22:20, every other bit zero
localparam integer LSN_DK_KH_LSB     = 0;
localparam integer LSN_DK_KW_LSB     = 4;
localparam integer LSN_DK_PT_LSB     = 8;
localparam integer LSN_DK_PB_LSB     = 12;
localparam integer LSN_DK_PL_LSB     = 16;
localparam integer LSN_DK_PR_LSB     = 20;
localparam [31:0]  LSN_DK_RSVD_MASK  = 32'hFF88_8888;
// OUT_CFG: NOUT-1 9:0, NP-1 16:10, CLUSTER_LOG2 21:20, SHIFT 28:24, others zero
localparam integer LSN_DO_NOUT_LSB   = 0;
localparam integer LSN_DO_NP_LSB     = 10;
localparam integer LSN_DO_CLOG2_LSB  = 20;
localparam integer LSN_DO_SHIFT_LSB  = 24;
localparam [31:0]  LSN_DO_RSVD_MASK  = 32'hE0CE_0000;

// ---------------------------------------------------------------- layer status codes
// Written back to the descriptor (STATUS 7:0, LAYER_TAG 31:16) and kept in
// the LAST_STATUS register.
localparam [7:0] LSN_ST_NONE         = 8'h00;   // no layer has ended yet
localparam [7:0] LSN_ST_OK           = 8'h01;
localparam [7:0] LSN_ST_DESC_ERR     = 8'h02;   // validation failed, layer not started
localparam [7:0] LSN_ST_FORMAT_ERR   = 8'h03;   // input stream format error
localparam [7:0] LSN_ST_PM_OVERFLOW  = 8'h04;   // one stripe does not fit the pixel memory
localparam [7:0] LSN_ST_OUT_BOUND    = 8'h05;   // output stream would pass its group stride
localparam [7:0] LSN_ST_ABORTED      = 8'h06;   // software abort
localparam [7:0] LSN_ST_FAULT        = 8'h07;   // uncorrectable fault (ECC, parity, AXI, watchdog)
localparam [7:0] LSN_ST_DRAIN_TMO    = 8'h08;   // a response never came after an abort
localparam [7:0] LSN_ST_KFORMAT_ERR  = 8'h09;   // compressed kernel blob format error

// ---------------------------------------------------------------- error sources
// Bit index in ERR_STATUS, ERR_ENABLE and the error-event vector.
localparam integer LSN_ES_PM_CE      = 0;    // pixel memory SEC-DED corrected
localparam integer LSN_ES_PM_UE      = 1;
localparam integer LSN_ES_KM_CE      = 2;    // kernel banks
localparam integer LSN_ES_KM_UE      = 3;
localparam integer LSN_ES_TRK_CE     = 4;    // input tracker
localparam integer LSN_ES_TRK_UE     = 5;
localparam integer LSN_ES_ROB_CE     = 6;    // read reorder buffer
localparam integer LSN_ES_ROB_UE     = 7;
localparam integer LSN_ES_WBUF_CE    = 8;    // write burst buffer
localparam integer LSN_ES_WBUF_UE    = 9;
localparam integer LSN_ES_DESC_PAR   = 10;   // descriptor queue parity
localparam integer LSN_ES_CTRL_PAR   = 11;   // controller state parity
localparam integer LSN_ES_BIAS_PAR   = 12;   // bias register file parity
localparam integer LSN_ES_WATCHDOG   = 13;   // no layer progress
localparam integer LSN_ES_AXI_TMO    = 14;   // AXI response timeout (per ID)
localparam integer LSN_ES_AXI_RERR   = 15;   // SLVERR or DECERR on R
localparam integer LSN_ES_AXI_BERR   = 16;   // SLVERR or DECERR on B
localparam integer LSN_ES_DESC_ERR   = 17;   // layer errors: end the layer, no fault output
localparam integer LSN_ES_FORMAT     = 18;
localparam integer LSN_ES_PM_OVF     = 19;
localparam integer LSN_ES_OUT_BOUND  = 20;
localparam integer LSN_ES_PRE_CE     = 21;   // PRE column buffers and chunk FIFO SEC-DED corrected
localparam integer LSN_ES_PRE_UE     = 22;
localparam integer LSN_ES_KFORMAT    = 23;   // layer error: compressed kernel blob format
localparam integer LSN_ES_NUM        = 24;
// class masks (bit set = member)
localparam [LSN_ES_NUM-1:0] LSN_ES_CE_MASK    = 24'h20_0155;  // 0,2,4,6,8,21
localparam [LSN_ES_NUM-1:0] LSN_ES_UE_MASK    = 24'h41_FEAA;  // 1,3,5,7,9,10..16,22
localparam [LSN_ES_NUM-1:0] LSN_ES_LAYER_MASK = 24'h9E_0000;  // 17..20,23
// ECC injection targets: one single/double request pair per protected RAM kind
localparam integer LSN_INJ_PM        = 0;
localparam integer LSN_INJ_KM        = 1;
localparam integer LSN_INJ_TRK       = 2;
localparam integer LSN_INJ_ROB       = 3;
localparam integer LSN_INJ_WBUF      = 4;
localparam integer LSN_INJ_PRE       = 5;    // PRE column buffers and chunk FIFO
localparam integer LSN_INJ_NUM       = 6;
// parity injection targets
localparam integer LSN_PINJ_DESC     = 0;
localparam integer LSN_PINJ_CTRL     = 1;
localparam integer LSN_PINJ_BIAS     = 2;
localparam integer LSN_PINJ_NUM      = 3;

// ---------------------------------------------------------------- layer configuration bus
// Broadcast by seq, stable from seq_layer_start to the end of the layer.
// Fields: name_LSB (position) and name_W (width). "_M1" = value minus one.
localparam integer LC_H_M1_W     = 10;  localparam integer LC_H_M1     = 0;
localparam integer LC_W_M1_W     = 10;  localparam integer LC_W_M1     = LC_H_M1     + LC_H_M1_W;
localparam integer LC_NIN_M1_W   = 10;  localparam integer LC_NIN_M1   = LC_W_M1     + LC_W_M1_W;
localparam integer LC_CPG_M1_W   = 7;   localparam integer LC_CPG_M1   = LC_NIN_M1   + LC_NIN_M1_W;
localparam integer LC_NGRP_M1_W  = 3;   localparam integer LC_NGRP_M1  = LC_CPG_M1   + LC_CPG_M1_W;
localparam integer LC_CPGL_M1_W  = 7;   localparam integer LC_CPGL_M1  = LC_NGRP_M1  + LC_NGRP_M1_W;
localparam integer LC_KH_M1_W    = 3;   localparam integer LC_KH_M1    = LC_CPGL_M1  + LC_CPGL_M1_W;
localparam integer LC_KW_M1_W    = 3;   localparam integer LC_KW_M1    = LC_KH_M1    + LC_KH_M1_W;
localparam integer LC_PADT_W     = 3;   localparam integer LC_PADT     = LC_KW_M1    + LC_KW_M1_W;
localparam integer LC_PADB_W     = 3;   localparam integer LC_PADB     = LC_PADT     + LC_PADT_W;
localparam integer LC_PADL_W     = 3;   localparam integer LC_PADL     = LC_PADB     + LC_PADB_W;
localparam integer LC_PADR_W     = 3;   localparam integer LC_PADR     = LC_PADL     + LC_PADL_W;
localparam integer LC_NOUT_M1_W  = 10;  localparam integer LC_NOUT_M1  = LC_PADR     + LC_PADR_W;
localparam integer LC_NP_M1_W    = 8;   localparam integer LC_NP_M1    = LC_NOUT_M1  + LC_NOUT_M1_W;
localparam integer LC_CLOG2_W    = 2;   localparam integer LC_CLOG2    = LC_NP_M1    + LC_NP_M1_W;
localparam integer LC_SHIFT_W    = 5;   localparam integer LC_SHIFT    = LC_CLOG2    + LC_CLOG2_W;
localparam integer LC_RELU_W     = 1;   localparam integer LC_RELU     = LC_SHIFT    + LC_SHIFT_W;
localparam integer LC_POOL_W     = 1;   localparam integer LC_POOL     = LC_RELU     + LC_RELU_W;
localparam integer LC_POOLC_W    = 1;   localparam integer LC_POOLC    = LC_POOL     + LC_POOL_W;
localparam integer LC_INT8_W     = 1;   localparam integer LC_INT8     = LC_POOLC    + LC_POOLC_W;   // INT8 mode
localparam integer LC_WCOMP_W    = 1;   localparam integer LC_WCOMP    = LC_INT8     + LC_INT8_W;    // compressed weights
// derived at layer start by seq
localparam integer LC_HCV_M1_W   = 10;  localparam integer LC_HCV_M1   = LC_WCOMP    + LC_WCOMP_W;   // conv output rows - 1
localparam integer LC_WCV_M1_W   = 10;  localparam integer LC_WCV_M1   = LC_HCV_M1   + LC_HCV_M1_W;  // conv output columns - 1
localparam integer LC_HO_M1_W    = 10;  localparam integer LC_HO_M1    = LC_WCV_M1   + LC_WCV_M1_W;  // stored output rows - 1
localparam integer LC_WO_M1_W    = 10;  localparam integer LC_WO_M1    = LC_HO_M1    + LC_HO_M1_W;   // stored output columns - 1
localparam integer LC_NSTR_M1_W  = 10;  localparam integer LC_NSTR_M1  = LC_WO_M1    + LC_WO_M1_W;   // stripes per pass - 1
localparam integer LC_KHKW_W     = 6;   localparam integer LC_KHKW     = LC_NSTR_M1  + LC_NSTR_M1_W; // kh*kw
localparam integer LC_SEGF_W     = 13;  localparam integer LC_SEGF     = LC_KHKW     + LC_KHKW_W;    // segments per row, full group
localparam integer LC_SEGL_W     = 13;  localparam integer LC_SEGL     = LC_SEGF     + LC_SEGF_W;    // segments per row, last group
localparam integer LC_IN_BASE_W  = 40;  localparam integer LC_IN_BASE  = LC_SEGL     + LC_SEGL_W;
localparam integer LC_IN_STR_W   = 32;  localparam integer LC_IN_STR   = LC_IN_BASE  + LC_IN_BASE_W;
localparam integer LC_KBASE_W    = 40;  localparam integer LC_KBASE    = LC_IN_STR   + LC_IN_STR_W;
localparam integer LC_OUT_BASE_W = 40;  localparam integer LC_OUT_BASE = LC_KBASE    + LC_KBASE_W;
localparam integer LC_OUT_STR_W  = 32;  localparam integer LC_OUT_STR  = LC_OUT_BASE + LC_OUT_BASE_W;
localparam integer LC_TAG_W      = 16;  localparam integer LC_TAG      = LC_OUT_STR  + LC_OUT_STR_W;
localparam integer LC_KBYTES_W   = 32;  localparam integer LC_KBYTES   = LC_TAG      + LC_TAG_W;     // KERNEL_BYTES
localparam integer LC_W          = LC_KBYTES + LC_KBYTES_W;

// ---------------------------------------------------------------- pass configuration bus
// Broadcast by seq, stable from seq_pass_start to the end of the pass.
localparam integer PC_IDX_W      = 10;  localparam integer PC_IDX      = 0;                        // pass index p
localparam integer PC_NP_M1_W    = 8;   localparam integer PC_NP_M1    = PC_IDX      + PC_IDX_W;   // Np' - 1 of this pass
localparam integer PC_OSEG_W     = 14;  localparam integer PC_OSEG     = PC_NP_M1    + PC_NP_M1_W; // output segments per row
localparam integer PC_KOFF_W     = 32;  localparam integer PC_KOFF     = PC_OSEG     + PC_OSEG_W;  // blob offset of the pass
localparam integer PC_KBYTES_W   = 32;  localparam integer PC_KBYTES   = PC_KOFF     + PC_KOFF_W;  // blob bytes of the pass
localparam integer PC_OUT_BASE_W = 40;  localparam integer PC_OUT_BASE = PC_KBYTES   + PC_KBYTES_W;// OUT_BASE + p*OUT_GROUP_STRIDE
localparam integer PC_FIRST_W    = 1;   localparam integer PC_FIRST    = PC_OUT_BASE + PC_OUT_BASE_W;
localparam integer PC_LAST_W     = 1;   localparam integer PC_LAST     = PC_FIRST    + PC_FIRST_W;
localparam integer PC_RESID_W    = 1;   localparam integer PC_RESID    = PC_LAST     + PC_LAST_W;  // input resident: no re-stream
localparam integer PC_KHALF_W    = 1;   localparam integer PC_KHALF    = PC_RESID    + PC_RESID_W; // kernel-bank half the pass reads
localparam integer PC_W          = PC_KHALF + PC_KHALF_W;

// ---------------------------------------------------------------- MBIST bus
// One RAM is selected by ID; the others ignore the bus and return zero.
localparam integer LSN_MB_ID_W       = 8;
localparam integer LSN_MB_AW         = 16;
localparam integer LSN_MB_DW         = 144;   // widest raw codeword (137) rounded up
localparam integer LSN_MB_ID_PM      = 'h00; // + bank index (up to 8)
localparam integer LSN_MB_ID_TRK     = 'h08;
localparam integer LSN_MB_ID_ROB     = 'h09;
localparam integer LSN_MB_ID_WBUF    = 'h0A;
localparam integer LSN_MB_ID_DESC    = 'h0B; // descriptor slots of the sequencer
localparam integer LSN_MB_ID_RHB     = 'h0C; // + read DMA head-buffer index (up to 4)
localparam integer LSN_MB_ID_PRE     = 'h10; // + PRE RAM index (up to 16)
localparam integer LSN_MB_ID_KB      = 'h80; // + MAC block index (up to 128)

// ---------------------------------------------------------------- fixed latencies
localparam integer LSN_PM_RD_LAT     = 3;     // pixel memory: grant to rd_valid
localparam integer LSN_RAM_ECC_LAT   = 2;     // lsn_ram_*_ecc: read to corrected data

// ---------------------------------------------------------------- lane FIFO entry
// {is_pix, eoc, eos, col[9:0], row[2:0], chan[9:0], value[15:0]}
localparam integer PXE_VALUE = 0;
localparam integer PXE_CHAN  = 16;
localparam integer PXE_ROW   = 26;
localparam integer PXE_COL   = 29;
localparam integer PXE_EOS   = 39;
localparam integer PXE_EOC   = 40;
localparam integer PXE_ISPIX = 41;
localparam integer PXE_W     = 42;
