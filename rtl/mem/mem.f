+incdir+rtl/include
rtl/mem/dbf_mem_slice.v
rtl/mem/dbf_mem_shim.v
rtl/mem/dbf_mem_ring.v
rtl/mem/dbf_mem_rd.v
rtl/mem/dbf_mem_wr.v
rtl/mem/dbf_mem_stream.v
rtl/mem/dbf_mem_range.v
rtl/mem/dbf_mem_pending.v
rtl/mem/dbf_mem_ctrl.v
rtl/mem/dbf_mem.v
