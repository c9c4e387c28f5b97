rtl/kmem/lsn_kbank.v
rtl/kmem/lsn_kmem_loader.v
rtl/kmem/lsn_kmem_wexp.v
