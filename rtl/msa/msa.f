rtl/msa/dbf_msa_rowreg.v
rtl/msa/dbf_msa_feed.v
rtl/msa/dbf_msa_moduli.v
rtl/msa/dbf_msa_seq.v
rtl/msa/dbf_msa_out.v
rtl/msa/dbf_msa.v
