dv/unit/common/tb_unit_pkg.sv
dv/unit/common/tb_unit_if.sv
dv/unit/common/tb_unit_spm.sv
dv/unit/common/tb_unit_driver.sv
dv/unit/common/tb_unit_chain.sv
