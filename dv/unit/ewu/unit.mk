TESTS += ewu_reduced ewu_full

EWU_SRCS := $(shell grep -hv '^+' rtl/common/common.f rtl/ewu/ewu.f 2>/dev/null)
EWU_TB_DEPS := rtl/common/common.f rtl/ewu/ewu.f $(EWU_SRCS) dv/checkers/dbf_lib_sva.sv \
	dv/checkers/dbf_ewu_sva.sv dv/unit/common/tb_unit.f $(shell cat dv/unit/common/tb_unit.f) \
	dv/unit/common/tb_unit_ports.svh \
	dv/unit/ewu/tb_ewu.sv dv/unit/ewu/ewu.vlt

# ewu_<size>: lanes, bank depth, random instructions, seeds
define ewu_unit_test
result-$(1): $(BUILD)/$(1)/sim

$(BUILD)/$(1)/sim: $(EWU_TB_DEPS)
	mkdir -p $(BUILD)
	$$(VERILATOR_SIM) -j 2 --top-module tb_ewu -Idv/unit/common -GLANES=$(2) -GBANK_DEPTH=$(3) \
		-GRANDOM_INSTRUCTIONS=$(4) dv/unit/ewu/ewu.vlt -f rtl/common/common.f -f rtl/ewu/ewu.f \
		dv/checkers/dbf_lib_sva.sv dv/checkers/dbf_ewu_sva.sv -f dv/unit/common/tb_unit.f \
		dv/unit/ewu/tb_ewu.sv \
		--Mdir $(BUILD)/$(1) -o sim >$(BUILD)/$(1).build.log 2>&1 \
		|| (tail -n 40 $(BUILD)/$(1).build.log; exit 1)

.PHONY: test-$(1)
test-$(1): $(BUILD)/$(1)/sim
	set -e; for seed in $(5); do $(BUILD)/$(1)/sim $$(COVERAGE_RUN) +seed=$$$$seed; done
endef

$(eval $(call ewu_unit_test,ewu_reduced,16,256,400,1 2 3 4 5 6 7 8))
$(eval $(call ewu_unit_test,ewu_full,256,32768,100,1))

# operands equal to a destination, under bursts of withheld read grants
TESTS += ewu_alias
result-ewu_alias: $(BUILD)/ewu_reduced/sim

.PHONY: test-ewu_alias
test-ewu_alias: $(BUILD)/ewu_reduced/sim
	set -e; for seed in 1 2 3 4 5 6 7 8; do $(BUILD)/ewu_reduced/sim $(COVERAGE_RUN) +seed=$$seed +alias_only; done

# KSIP with SRC2 on DST0 while the read port is held by a client ranked ahead
TESTS += ewu_busy_read
result-ewu_busy_read: $(BUILD)/ewu_reduced/sim

.PHONY: test-ewu_busy_read
test-ewu_busy_read: $(BUILD)/ewu_reduced/sim
	set -e; for seed in 1 2 3 4; do $(BUILD)/ewu_reduced/sim $(COVERAGE_RUN) +seed=$$seed +busy_read_only; done
