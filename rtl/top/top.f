rtl/top/lsn_host_bus.v
rtl/top/lsn_host_mbist.v
rtl/top/lsn_host_collect.v
rtl/top/lsn_host_safety.v
rtl/top/lsn_part_bus.v
rtl/top/lsn_part_seq.v
rtl/top/lsn_part_rdma_req.v
rtl/top/lsn_part_rdma_rsp.v
rtl/top/lsn_part_rdma_stg.v
rtl/top/lsn_part_rdma.v
rtl/top/lsn_part_wdma.v
rtl/top/lsn_part_host.v
rtl/top/lsn_part_unpack.v
rtl/top/lsn_part_pmem.v
rtl/top/lsn_part_rowfsm.v
rtl/top/lsn_part_alloc.v
rtl/top/lsn_part_input.v
rtl/top/lsn_part_sctl.v
rtl/top/lsn_part_macgrp.v
rtl/top/lsn_part_slice.v
rtl/top/lsn_part_kload.v
rtl/top/lsn_part_pcol.v
rtl/top/lsn_part_pred.v
rtl/top/lsn_part_pact.v
rtl/top/lsn_part_penc.v
rtl/top/lsn_part_preside.v
rtl/top/lsn_npu.v
