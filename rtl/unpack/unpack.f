rtl/unpack/lsn_unpack_nx.v
rtl/unpack/lsn_unpack_chain.v
rtl/unpack/lsn_unpack_parse.v
rtl/unpack/lsn_unpack_pack.v
rtl/unpack/lsn_unpack_wq.v
rtl/unpack/lsn_unpack.v
