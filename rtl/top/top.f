rtl/top/dbf_stream_switch.v
rtl/top/dbf_xch_fwd.v
rtl/top/dbf_cluster_aon.v
rtl/top/dbf_cluster_core.v
rtl/top/dbf_cluster.v
