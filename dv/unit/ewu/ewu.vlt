`verilator_config
no_inline -module "dbf_ewu_lane"
no_inline -module "dbf_barrett_mul_add"
