rtl/idp/lsn_idp_find2.v
rtl/idp/lsn_idp_lahead.v
rtl/idp/lsn_idp_fetch.v
rtl/idp/lsn_idp_rdport.v
rtl/idp/lsn_idp_nxwin.v
rtl/idp/lsn_idp_window.v
rtl/idp/lsn_idp_grpnx.v
rtl/idp/lsn_idp_fstage.v
rtl/idp/lsn_idp_coord.v
rtl/idp/lsn_idp_rowfsm.v
rtl/idp/lsn_idp_merge.v
rtl/idp/lsn_idp_ctl.v
rtl/idp/lsn_idp.v
