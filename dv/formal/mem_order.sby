[tasks]
ci
deep

[options]
mode bmc
ci: depth 13
ci: timeout 300
deep: depth 16

[engines]
abc bmc3

[script]
read_slang -I . --top dbf_mem_order_formal dbf_mem_stream.v dbf_mem_order_formal.sv
prep -top dbf_mem_order_formal

[files]
rtl/include/dbf_defs.vh
rtl/mem/dbf_mem_stream.v
dv/formal/dbf_mem_order_formal.sv
