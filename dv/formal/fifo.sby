[tasks]
depth1
depth3
depth4

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
depth1: read_slang -G WIDTH=2 -G DEPTH=1 --top dbf_fifo_formal dbf_fifo.v dbf_fifo_formal.sv
depth3: read_slang -G WIDTH=2 -G DEPTH=3 --top dbf_fifo_formal dbf_fifo.v dbf_fifo_formal.sv
depth4: read_slang -G WIDTH=2 -G DEPTH=4 --top dbf_fifo_formal dbf_fifo.v dbf_fifo_formal.sv
prep -top dbf_fifo_formal

[files]
rtl/common/dbf_fifo.v
dv/formal/dbf_fifo_formal.sv
