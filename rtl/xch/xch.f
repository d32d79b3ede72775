rtl/xch/dbf_xch_send.v
rtl/xch/dbf_xch_recv.v
rtl/xch/dbf_xch.v
