rtl/msa/dbf_msa_delay.v
rtl/msa/dbf_msa_skew.v
rtl/msa/dbf_msa_pe.v
rtl/msa/dbf_msa_reducer.v
rtl/msa/dbf_msa_array.v
