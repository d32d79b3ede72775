`verilator_config
no_inline -module "dbf_aut_lane"
