+incdir+rtl/include
rtl/ntt/dbf_ntt_butterfly.v
rtl/ntt/dbf_ntt_seed_map.v
rtl/ntt/dbf_ntt_layer.v
rtl/ntt/dbf_ntt_tables.v
rtl/ntt/dbf_ntt_sched.v
rtl/ntt/dbf_ntt_queue.v
rtl/ntt/dbf_ntt_frames.v
rtl/ntt/dbf_ntt_rotate.v
rtl/ntt/dbf_ntt_input.v
rtl/ntt/dbf_ntt_output.v
rtl/ntt/dbf_ntt.v
