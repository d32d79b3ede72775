+incdir+rtl/include
rtl/common/dbf_mont_mul.v
rtl/common/dbf_barrett_mul_add.v
rtl/common/dbf_mod_add.v
rtl/common/dbf_mod_sub.v
rtl/common/dbf_fifo.v
rtl/common/dbf_skid.v
rtl/common/dbf_wide_skid.v
rtl/common/dbf_copy_reg.v
rtl/common/dbf_ram_1r1w.v
rtl/common/dbf_ram_fifo.v
rtl/common/dbf_row_reader.v
rtl/common/dbf_clock_gate.v
rtl/common/dbf_reset_sync.v
rtl/common/dbf_iso_clamp.v
