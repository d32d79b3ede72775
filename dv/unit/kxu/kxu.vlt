`verilator_config
no_inline -module "dbf_ram_1r1w"
no_inline -module "dbf_kxu_round"
