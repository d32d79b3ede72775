[tasks]
lanes16
lanes32

[options]
mode prove
depth 8
timeout 300

[engines]
smtbmc bitwuzla

[script]
lanes16: read_slang -G CHECK_BOUND=1 -G LANES=16 -G BANK_DEPTH=64 --top dbf_xch_formal dbf_skid.v dbf_clock_gate_formal.v dbf_xch_send.v dbf_xch_recv.v dbf_xch.v dbf_xch_fwd.v dbf_xch_formal.sv
lanes32: read_slang -G CHECK_BOUND=1 -G LANES=32 -G BANK_DEPTH=64 --top dbf_xch_formal dbf_skid.v dbf_clock_gate_formal.v dbf_xch_send.v dbf_xch_recv.v dbf_xch.v dbf_xch_fwd.v dbf_xch_formal.sv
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
