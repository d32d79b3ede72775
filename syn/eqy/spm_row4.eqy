[options]
splitnets on

[gold]
read_verilog gold/dbf_spm_age.v gold/dbf_spm_wr_arb.v
chparam -set LANES 16 dbf_spm_wr_arb
prep -top dbf_spm_wr_arb

[gate]
read_verilog gold/dbf_spm_age.v gate/dbf_spm_wr_arb.v
chparam -set LANES 16 dbf_spm_wr_arb
prep -top dbf_spm_wr_arb

[strategy sat]
use sat
depth 10
