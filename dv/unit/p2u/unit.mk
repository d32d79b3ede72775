TESTS += p2u_reduced

P2U_SRCS := $(shell grep -hv '^+' rtl/common/common.f rtl/p2u/p2u.f 2>/dev/null)
P2U_TB_DEPS := rtl/common/common.f rtl/p2u/p2u.f $(P2U_SRCS) dv/checkers/dbf_lib_sva.sv dv/checkers/dbf_p2u_sva.sv \
	dv/unit/common/tb_unit.f $(shell cat dv/unit/common/tb_unit.f) \
	dv/unit/common/tb_unit_ports.svh dv/unit/p2u/tb_p2u.sv \
	dv/unit/p2u/p2u.vlt

$(BUILD)/p2u_reduced/sim: $(P2U_TB_DEPS)
	mkdir -p $(BUILD)
	$(VERILATOR_SIM) -j 2 --top-module tb_p2u -Idv/unit/common -GLANES=16 -GBANK_DEPTH=256 dv/unit/p2u/p2u.vlt \
		-f rtl/common/common.f -f rtl/p2u/p2u.f dv/checkers/dbf_lib_sva.sv dv/checkers/dbf_p2u_sva.sv \
		-f dv/unit/common/tb_unit.f \
		dv/unit/p2u/tb_p2u.sv \
		--Mdir $(BUILD)/p2u_reduced -o sim >$(BUILD)/p2u_reduced.build.log 2>&1 \
		|| (tail -n 40 $(BUILD)/p2u_reduced.build.log; exit 1)

result-p2u_reduced: $(BUILD)/p2u_reduced/sim

.PHONY: test-p2u_reduced
test-p2u_reduced: $(BUILD)/p2u_reduced/sim
	set -e; for seed in 1 2 3; do $(BUILD)/p2u_reduced/sim $(COVERAGE_RUN) +verilator+seed+$$seed; done
