[options]
mode prove
depth 4
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -G WINDOW_DEPTH=4 -G RANGE_W=3 --top dbf_cp_window_formal dbf_ram_1r1w.v dbf_cp_pair.v dbf_cp_window.v dbf_cp_window_formal.sv
prep -top dbf_cp_window_formal
flatten
memory_map
opt -fast
setundef -anyseq

[files]
rtl/include/dbf_defs.vh
rtl/common/dbf_ram_1r1w.v
rtl/cp/dbf_cp_pair.v
rtl/cp/dbf_cp_window.v
dv/formal/dbf_cp_window_formal.sv
