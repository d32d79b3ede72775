`verilator_config
no_inline -module "dbf_ram_1r1w"
no_inline -module "dbf_msa_pe"
no_inline -module "dbf_msa_reducer"
