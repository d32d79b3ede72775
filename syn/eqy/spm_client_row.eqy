# the banks are black boxes, so their inputs must match and their read data
# is the same free value in both designs
[gold]
read_verilog -Irtl/include gold/dbf_ram_1r1w.v gold/dbf_copy_reg.v gold/dbf_spm_butterfly.v gold/dbf_spm_switch_reg.v gold/dbf_spm_age.v gold/dbf_spm_rd_arb.v gold/dbf_spm_wr_arb.v gold/dbf_spm_sleep.v gold/dbf_spm_bank.v gold/dbf_spm.v gold/dbf_spm_client_eqy.v gold/dbf_spm_client_port.v
blackbox dbf_ram_1r1w
script client.ys
prep -flatten -top dbf_spm_client_eqy

[gate]
read_verilog -Irtl/include gold/dbf_ram_1r1w.v gold/dbf_copy_reg.v gold/dbf_spm_butterfly.v gold/dbf_spm_switch_reg.v gold/dbf_spm_age.v gold/dbf_spm_rd_arb.v gold/dbf_spm_wr_arb.v gold/dbf_spm_sleep.v gold/dbf_spm_bank.v gold/dbf_spm.v gold/dbf_spm_client_eqy.v gate/dbf_spm_client_port.v
blackbox dbf_ram_1r1w
script client.ys
prep -flatten -top dbf_spm_client_eqy

# the offset nets differ by design, so they stay inside the partitions that
# read them and only what the scratchpad makes of them is compared
[match *]
gold-nomatch unit_c
gold-nomatch rd_req_c
gold-nomatch u_port.m_rd_req_c
gold-nomatch u_spm.s_rd_req_c
gate-nomatch unit_c
gate-nomatch rd_req_c
gate-nomatch u_port.m_rd_req_c
gate-nomatch u_spm.s_rd_req_c

# fewer, larger partitions, because one per bit takes an hour
[collect *]
join *

# the write-merge partition is too large for SAT with undefined values, so
# a partition that SAT leaves open goes to PDR after SAT sweeping
[strategy sat]
use sat
depth 2
timeout 20

[strategy pdr]
use sby
depth 1
engine abc fraig; pdr
