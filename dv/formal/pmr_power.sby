[options]
mode prove
depth 8
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang --top dbf_pmr_power_formal dbf_pmr_power.v dbf_pmr_power_formal.sv
prep -top dbf_pmr_power_formal

[files]
rtl/pmr/dbf_pmr_power.v
dv/formal/dbf_pmr_power_formal.sv
