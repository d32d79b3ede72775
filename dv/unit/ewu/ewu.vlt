`verilator_config
no_inline -module "dbf_ewu_lane"
no_inline -module "dbf_mont_mul"
no_inline -module "dbf_mont_mul_add"
