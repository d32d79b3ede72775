[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top dbf_mem_order_formal dbf_mem_stream.v dbf_mem_order_formal.sv
prep -top dbf_mem_order_formal
flatten
memory_map
opt -fast
setundef -anyseq

[files]
rtl/include/dbf_defs.vh
rtl/mem/dbf_mem_stream.v
dv/formal/dbf_mem_order_formal.sv
