[tasks]
units2
units3

[options]
mode prove
units2: depth 2
units3: depth 5
timeout 300

[engines]
smtbmc bitwuzla

[script]
units2: read_slang -G WINDOW_DEPTH=4 -G RANGE_W=3 --top dbf_cp_issue_formal dbf_fifo.v dbf_ram_1r1w.v dbf_cp_queue.v dbf_cp_issue.v dbf_cp_issue_formal.sv
units3: read_slang -G UNITS_PRESENT=9'b000001111 -G WINDOW_DEPTH=4 -G RANGE_W=3 --top dbf_cp_issue_formal dbf_fifo.v dbf_ram_1r1w.v dbf_cp_queue.v dbf_cp_issue.v dbf_cp_issue_formal.sv
prep -top dbf_cp_issue_formal
flatten
memory_map
opt -fast
techmap
opt -fast
setundef -anyseq

[files]
rtl/include/dbf_defs.vh
rtl/common/dbf_fifo.v
rtl/common/dbf_ram_1r1w.v
rtl/cp/dbf_cp_queue.v
rtl/cp/dbf_cp_issue.v
dv/formal/dbf_cp_issue_formal.sv
