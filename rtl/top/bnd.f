rtl/top/lsn_bnd_clr.v
rtl/top/lsn_bnd_inj.v
rtl/top/lsn_bnd_grp_tx.v
rtl/top/lsn_bnd_grp_rx.v
rtl/top/lsn_bnd_lane_tx.v
rtl/top/lsn_bnd_lane_rx.v
rtl/top/lsn_bnd_mbcp.v
