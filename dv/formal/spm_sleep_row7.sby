[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top dbf_spm_sleep_row7_formal dbf_copy_reg.v dbf_spm_sleep.v dbf_spm_sleep_row7.v dbf_spm_sleep_row7_formal.sv
prep -top dbf_spm_sleep_row7_formal

[files]
dbf_copy_reg.v
dbf_spm_sleep.v
dbf_spm_sleep_row7.v
dbf_spm_sleep_row7_formal.sv
