`verilator_config

// repeated per-lane modules keep one copy of their code
no_inline -module "dbf_mont_mul"
no_inline -module "dbf_barrett_mul_add"
no_inline -module "dbf_mod_add"
no_inline -module "dbf_mod_sub"
no_inline -module "dbf_ram_1r1w"
no_inline -module "dbf_ntt_bfly*"
no_inline -module "dbf_ntt_butterfly*"
no_inline -module "dbf_ewu_lane*"
no_inline -module "dbf_kxu_round"
no_inline -module "dbf_aut_lane"
no_inline -module "dbf_p2u_lane"
no_inline -module "dbf_spm_butterfly*"
no_inline -module "dbf_msa_pe*"
no_inline -module "dbf_msa_reducer*"
