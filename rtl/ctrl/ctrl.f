rtl/ctrl/lsn_alloc.v
rtl/ctrl/lsn_ctrl.v
