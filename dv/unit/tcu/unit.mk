TESTS += tcu

TCU_TB_DEPS := rtl/tcu/tcu.f $(shell cat rtl/tcu/tcu.f) rtl/common/dbf_ram_1r1w.v \
	dv/checkers/dbf_tcu_sva.sv dv/checkers/dbf_lib_sva.sv dv/unit/tcu/tb_dbf_tcu.sv

$(BUILD)/tcu/sim: $(TCU_TB_DEPS)
	@mkdir -p $(BUILD)/tcu
	$(VERILATOR_SIM) -j 2 --top-module tb_dbf_tcu -f rtl/tcu/tcu.f -f rtl/common/common.f \
		dv/checkers/dbf_lib_sva.sv dv/checkers/dbf_tcu_sva.sv dv/unit/tcu/tb_dbf_tcu.sv \
		--Mdir $(BUILD)/tcu -o sim >$(BUILD)/tcu.build.log 2>&1 \
		|| (tail -n 40 $(BUILD)/tcu.build.log; exit 1)

result-tcu: $(BUILD)/tcu/sim

.PHONY: test-tcu
test-tcu: $(BUILD)/tcu/sim
	$(BUILD)/tcu/sim $(COVERAGE_RUN) +verilator+seed+7 +verilator+rand+reset+2

# a table of 16 moduli, as in the layout build
TESTS += tcu_small

$(BUILD)/tcu_small/sim: $(TCU_TB_DEPS)
	@mkdir -p $(BUILD)/tcu_small
	$(VERILATOR_SIM) -j 2 --top-module tb_dbf_tcu -GNUM_MODULI=16 -f rtl/tcu/tcu.f \
		-f rtl/common/common.f dv/checkers/dbf_lib_sva.sv dv/checkers/dbf_tcu_sva.sv \
		dv/unit/tcu/tb_dbf_tcu.sv --Mdir $(BUILD)/tcu_small -o sim \
		>$(BUILD)/tcu_small.build.log 2>&1 || (tail -n 40 $(BUILD)/tcu_small.build.log; exit 1)

result-tcu_small: $(BUILD)/tcu_small/sim

.PHONY: test-tcu_small
test-tcu_small: $(BUILD)/tcu_small/sim
	$(BUILD)/tcu_small/sim $(COVERAGE_RUN) +verilator+seed+8 +verilator+rand+reset+2
