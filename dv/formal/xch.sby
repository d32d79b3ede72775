[options]
mode prove
depth 6
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -G LANES=16 -G BANK_DEPTH=64 --top dbf_xch_formal dbf_skid.v dbf_clock_gate_formal.v dbf_xch_send.v dbf_xch_recv.v dbf_xch.v dbf_xch_fwd.v dbf_xch_formal.sv
prep -top dbf_xch_formal
flatten
memory_map
opt -fast
setundef -anyseq

[files]
rtl/include/dbf_defs.vh
rtl/common/dbf_skid.v
dv/formal/dbf_clock_gate_formal.v
rtl/xch/dbf_xch_send.v
rtl/xch/dbf_xch_recv.v
rtl/xch/dbf_xch.v
rtl/top/dbf_xch_fwd.v
dv/formal/dbf_xch_formal.sv
