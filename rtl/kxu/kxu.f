rtl/kxu/dbf_kxu_round.v
rtl/kxu/dbf_kxu_stage.v
rtl/kxu/dbf_kxu_ring.v
rtl/kxu/dbf_kxu_sampler.v
rtl/kxu/dbf_kxu.v
+incdir+rtl/include
