[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -G LANES=1 -G ROUTE_DEPTH=2 --top dbf_stream_switch_formal dbf_fifo.v dbf_skid.v dbf_stream_switch.v dbf_stream_switch_formal.sv
prep -top dbf_stream_switch_formal

[files]
rtl/include/dbf_defs.vh
rtl/common/dbf_fifo.v
rtl/common/dbf_skid.v
rtl/top/dbf_stream_switch.v
dv/formal/dbf_stream_switch_formal.sv
