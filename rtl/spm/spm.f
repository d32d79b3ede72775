+incdir+rtl/include
rtl/spm/dbf_spm_butterfly.v
rtl/spm/dbf_spm_switch_reg.v
rtl/spm/dbf_spm_age.v
rtl/spm/dbf_spm_rd_arb.v
rtl/spm/dbf_spm_wr_arb.v
rtl/spm/dbf_spm_sleep.v
rtl/spm/dbf_spm_bank.v
rtl/spm/dbf_spm.v
