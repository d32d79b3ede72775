+incdir+rtl/include
-f rtl/common/common.f
-f rtl/spm/spm.f
-f rtl/tcu/tcu.f
-f rtl/pmr/pmr.f
-f rtl/cp/cp.f
-f rtl/mem/mem.f
-f rtl/ntt/ntt.f
-f rtl/ewu/ewu.f
-f rtl/msa/msa.f
-f rtl/top/top.f
