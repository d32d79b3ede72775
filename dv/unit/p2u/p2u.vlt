`verilator_config
no_inline -module "dbf_p2u_lane"
no_inline -module "dbf_mont_mul"
