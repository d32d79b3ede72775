[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -G WIDTH=2 --top dbf_skid_formal dbf_skid.v dbf_skid_formal.sv
prep -top dbf_skid_formal

[files]
rtl/common/dbf_skid.v
dv/formal/dbf_skid_formal.sv
