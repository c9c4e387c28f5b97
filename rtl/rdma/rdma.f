rtl/rdma/lsn_rdma_stream.v
rtl/rdma/lsn_rdma_slots.v
rtl/rdma/lsn_rdma_rob.v
rtl/rdma/lsn_rdma_stage.v
rtl/rdma/lsn_rdma_policy.v
rtl/rdma/lsn_rdma_req.v
rtl/rdma/lsn_rdma_rsp.v
rtl/rdma/lsn_rdma_stg.v
rtl/rdma/lsn_rdma.v
