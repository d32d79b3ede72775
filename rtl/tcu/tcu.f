rtl/tcu/dbf_tcu_mul_lo.v
rtl/tcu/dbf_tcu_const.v
rtl/tcu/dbf_tcu.v
