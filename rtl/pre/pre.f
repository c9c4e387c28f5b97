rtl/pre/lsn_pre_colslice.v
rtl/pre/lsn_pre_fill.v
rtl/pre/lsn_pre_lanesel.v
rtl/pre/lsn_pre_sched.v
rtl/pre/lsn_pre_reduce.v
rtl/pre/lsn_pre_biasrf.v
rtl/pre/lsn_pre_biasadd.v
rtl/pre/lsn_pre_rescale.v
rtl/pre/lsn_pre_pool.v
rtl/pre/lsn_pre_ckfifo.v
rtl/pre/lsn_pre_align.v
rtl/pre/lsn_pre_encoder.v
rtl/pre/lsn_pre_pack.v
rtl/pre/lsn_pre_out.v
rtl/pre/lsn_pre_red.v
rtl/pre/lsn_pre_act.v
rtl/pre/lsn_pre.v
