`verilator_config
no_inline -module "dbf_ntt_butterfly"
no_inline -module "dbf_mont_mul"
no_inline -module "dbf_ram_1r1w"
