[tasks]
read_full read
read_reduced read
write_full write
write_reduced write

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_full: read_slang --single-unit -G LANES=256 -G BANK_DEPTH=16 --top dbf_mem_own_read_formal dbf_mem_own_read_formal.sv dbf_fifo.v dbf_skid.v dbf_copy_reg.v dbf_ram_1r1w.v dbf_mem_rd.v
read_reduced: read_slang --single-unit -G LANES=16 -G BANK_DEPTH=16 --top dbf_mem_own_read_formal dbf_mem_own_read_formal.sv dbf_fifo.v dbf_skid.v dbf_copy_reg.v dbf_ram_1r1w.v dbf_mem_rd.v
write_full: read_slang --single-unit -G LANES=256 -G BANK_DEPTH=16 --top dbf_mem_own_write_formal dbf_mem_own_write_formal.sv dbf_fifo.v dbf_ram_1r1w.v dbf_ram_fifo.v dbf_mem_wr.v
write_reduced: read_slang --single-unit -G LANES=16 -G BANK_DEPTH=16 --top dbf_mem_own_write_formal dbf_mem_own_write_formal.sv dbf_fifo.v dbf_ram_1r1w.v dbf_ram_fifo.v dbf_mem_wr.v
read: prep -top dbf_mem_own_read_formal
write: prep -top dbf_mem_own_write_formal
flatten
memory_map
opt -fast

[files]
rtl/include/dbf_defs.vh
rtl/common/dbf_fifo.v
rtl/common/dbf_skid.v
rtl/common/dbf_copy_reg.v
rtl/common/dbf_ram_1r1w.v
rtl/common/dbf_ram_fifo.v
rtl/mem/dbf_mem_rd.v
rtl/mem/dbf_mem_wr.v
dv/formal/dbf_mem_own_ids.svh
dv/formal/dbf_mem_own_read_formal.sv
dv/formal/dbf_mem_own_write_formal.sv
