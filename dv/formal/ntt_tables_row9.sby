[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang --top dbf_ntt_tables_row9_formal dbf_mont_mul.v dbf_ram_1r1w.v dbf_ntt_tables.v dbf_ntt_tables_row9_formal.sv row9_bind.sv
prep -top dbf_ntt_tables_row9_formal
cutpoint w:dut.product
memory_map
opt -fast

[files]
dbf_defs.vh
dbf_mont_mul.v
dbf_ram_1r1w.v
dbf_ntt_tables.v
dbf_ntt_tables_row9_formal.sv
row9_bind.sv
