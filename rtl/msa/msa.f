rtl/msa/dbf_msa_delay.v
rtl/msa/dbf_msa_skew.v
rtl/msa/dbf_msa_pe.v
rtl/msa/dbf_msa_reducer.v
rtl/msa/dbf_msa_array.v
rtl/msa/dbf_msa_rowreg.v
rtl/msa/dbf_msa_feed.v
rtl/msa/dbf_msa_moduli.v
rtl/msa/dbf_msa_seq.v
rtl/msa/dbf_msa_out.v
rtl/msa/dbf_msa.v
