[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -G CLIENTS=3 -G LANES=2 -G AGE_LIMIT=2 --top dbf_spm_wr_arb_formal dbf_spm_age.v dbf_spm_wr_arb.v dbf_spm_wr_arb_formal.sv
prep -top dbf_spm_wr_arb_formal

[files]
rtl/spm/dbf_spm_age.v
rtl/spm/dbf_spm_wr_arb.v
dv/formal/dbf_spm_wr_arb_formal.sv
