TESTS += aut_reduced aut_full

AUT_SRCS := $(shell grep -hv '^+' rtl/common/common.f rtl/aut/aut.f 2>/dev/null)
AUT_TB_DEPS := rtl/common/common.f rtl/aut/aut.f $(AUT_SRCS) dv/checkers/dbf_lib_sva.sv dv/checkers/dbf_aut_sva.sv \
	dv/unit/common/tb_unit.f $(shell cat dv/unit/common/tb_unit.f) \
	dv/unit/common/tb_unit_ports.svh dv/unit/aut/tb_aut.sv \
	dv/unit/aut/aut.vlt

# aut_<size>: lanes, bank depth, random instructions, seeds
define aut_unit_test
result-$(1): $(BUILD)/$(1)/sim

$(BUILD)/$(1)/sim: $(AUT_TB_DEPS)
	mkdir -p $(BUILD)
	$$(VERILATOR_SIM) -j 2 --top-module tb_aut -Idv/unit/common -GLANES=$(2) -GBANK_DEPTH=$(3) \
		-GRANDOM_INSTRUCTIONS=$(4) dv/unit/aut/aut.vlt -f rtl/common/common.f -f rtl/aut/aut.f \
		dv/checkers/dbf_lib_sva.sv dv/checkers/dbf_aut_sva.sv -f dv/unit/common/tb_unit.f dv/unit/aut/tb_aut.sv \
		--Mdir $(BUILD)/$(1) -o sim >$(BUILD)/$(1).build.log 2>&1 \
		|| (tail -n 40 $(BUILD)/$(1).build.log; exit 1)

.PHONY: test-$(1)
test-$(1): $(BUILD)/$(1)/sim
	set -e; for seed in $(5); do $(BUILD)/$(1)/sim $$(COVERAGE_RUN) +verilator+seed+$$$$seed; done
endef

$(eval $(call aut_unit_test,aut_reduced,16,256,300,1 2 3 4))
$(eval $(call aut_unit_test,aut_full,256,32768,40,1))
