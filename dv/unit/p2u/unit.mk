TESTS += p2u_reduced p2u_full

P2U_SRCS := $(shell grep -hv '^+' rtl/common/common.f rtl/p2u/p2u.f 2>/dev/null)
P2U_TB_DEPS := rtl/common/common.f rtl/p2u/p2u.f $(P2U_SRCS) dv/checkers/dbf_lib_sva.sv dv/checkers/dbf_p2u_sva.sv \
	dv/unit/common/tb_unit.f $(shell cat dv/unit/common/tb_unit.f) \
	dv/unit/common/tb_unit_ports.svh dv/unit/p2u/tb_p2u.sv \
	dv/unit/p2u/p2u.vlt

# p2u_<size>: lanes, bank depth, random instructions, seeds
define p2u_unit_test
result-$(1): $(BUILD)/$(1)/sim

$(BUILD)/$(1)/sim: $(P2U_TB_DEPS)
	mkdir -p $(BUILD)
	$$(VERILATOR_SIM) -j 2 --top-module tb_p2u -Idv/unit/common -GLANES=$(2) -GBANK_DEPTH=$(3) \
		-GRANDOM_INSTRUCTIONS=$(4) dv/unit/p2u/p2u.vlt \
		-f rtl/common/common.f -f rtl/p2u/p2u.f dv/checkers/dbf_lib_sva.sv dv/checkers/dbf_p2u_sva.sv \
		-f dv/unit/common/tb_unit.f \
		dv/unit/p2u/tb_p2u.sv \
		--Mdir $(BUILD)/$(1) -o sim >$(BUILD)/$(1).build.log 2>&1 \
		|| (tail -n 40 $(BUILD)/$(1).build.log; exit 1)

.PHONY: test-$(1)
test-$(1): $(BUILD)/$(1)/sim
	set -e; for seed in $(5); do $(BUILD)/$(1)/sim $$(COVERAGE_RUN) +verilator+seed+$$$$seed; done
endef

$(eval $(call p2u_unit_test,p2u_reduced,16,256,120,1 2 3))
$(eval $(call p2u_unit_test,p2u_full,256,32768,24,1))
