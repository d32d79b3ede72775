+incdir+rtl/include
rtl/cp/dbf_cp_fetch.v
rtl/cp/dbf_cp_bound.v
rtl/cp/dbf_cp_decode.v
rtl/cp/dbf_cp_pair.v
rtl/cp/dbf_cp_window.v
rtl/cp/dbf_cp_queue.v
rtl/cp/dbf_cp_issue.v
rtl/cp/dbf_cp_poison.v
rtl/cp/dbf_cp_cpl.v
rtl/cp/dbf_cp.v
