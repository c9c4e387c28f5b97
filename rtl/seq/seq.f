rtl/seq/lsn_seq_dfetch.v
rtl/seq/lsn_seq_region.v
rtl/seq/lsn_seq_valid.v
rtl/seq/lsn_seq_pass.v
rtl/seq/lsn_seq.v
rtl/seq/lsn_seq_kpass.v
