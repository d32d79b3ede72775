CP_SRCS := $(shell cat rtl/common/common.f rtl/cp/cp.f 2>/dev/null | grep -v '^+')
CP_TB := dv/unit/cp/tb_cp.sv dv/unit/cp/tb_cp_ref.svh dv/unit/cp/tb_cp_program.svh \
	dv/checkers/dbf_cp_sva.sv
CP_REDUCED := -GLANES=16 -GBANK_DEPTH=256
CP_FULL := -GLANES=256 -GBANK_DEPTH=32768 -GARRAY_ROWS=16 -GROWREG_DEPTH=8192

# cp_unit_build: build name, parameters
define cp_unit_build
$(BUILD)/$(1)/sim: rtl/common/common.f rtl/cp/cp.f $(CP_SRCS) $(CP_TB)
	$$(VERILATOR_SIM) -j 2 --top-module tb_cp $(2) -Idv/unit/cp -f rtl/common/common.f \
		-f rtl/cp/cp.f dv/checkers/dbf_cp_sva.sv dv/unit/cp/tb_cp.sv --Mdir $(BUILD)/$(1) -o sim \
		>$(BUILD)/$(1).build.log 2>&1 || (tail -n 40 $(BUILD)/$(1).build.log; exit 1)
endef

# The three reduced-size tests share one simulator. The test runner builds it
# once before any of them starts, because it is a prerequisite of each result.
$(eval $(call cp_unit_build,cp_reduced,$(CP_REDUCED)))
$(eval $(call cp_unit_build,cp_random_full,$(CP_FULL)))

TESTS += cp_directed cp_random cp_reset cp_random_full

result-cp_directed result-cp_random result-cp_reset: $(BUILD)/cp_reduced/sim
result-cp_random_full: $(BUILD)/cp_random_full/sim

.PHONY: test-cp_directed test-cp_random test-cp_reset test-cp_random_full
test-cp_directed: $(BUILD)/cp_reduced/sim
	$(BUILD)/cp_reduced/sim $(COVERAGE_RUN) +test=directed +seed=11 +verilator+seed+11

test-cp_random: $(BUILD)/cp_reduced/sim
	$(BUILD)/cp_reduced/sim $(COVERAGE_RUN) +test=random +seed=1 +verilator+seed+1 +count=300
	$(BUILD)/cp_reduced/sim $(COVERAGE_RUN) +test=random +seed=2 +verilator+seed+2 +count=300
	$(BUILD)/cp_reduced/sim $(COVERAGE_RUN) +test=random +seed=3 +verilator+seed+3 +count=300 +errors=1
	$(BUILD)/cp_reduced/sim $(COVERAGE_RUN) +test=random +seed=4 +verilator+seed+4 +count=300 +errors=1

test-cp_reset: $(BUILD)/cp_reduced/sim
	$(BUILD)/cp_reduced/sim $(COVERAGE_RUN) +test=reset +seed=6 +verilator+seed+6 +count=150

test-cp_random_full: $(BUILD)/cp_random_full/sim
	$(BUILD)/cp_random_full/sim $(COVERAGE_RUN) +test=placement +seed=5 +verilator+seed+5
	$(BUILD)/cp_random_full/sim $(COVERAGE_RUN) +test=random +seed=5 +verilator+seed+5 +count=200 +errors=1
