TESTS += pmr pmr_reset_off

PMR_TB_DEPS := rtl/pmr/pmr.f $(shell cat rtl/pmr/pmr.f) dv/checkers/dbf_pmr_sva.sv \
	dv/unit/pmr/tb_dbf_pmr.sv dv/unit/pmr/dbf_regs_check.c sw/include/dbf_regs.h

# the register header is compiled into the testbench, so a slip in it fails
$(BUILD)/pmr/sim: $(PMR_TB_DEPS)
	@mkdir -p $(BUILD)/pmr
	$(VERILATOR_SIM) -j 2 --top-module tb_dbf_pmr -f rtl/pmr/pmr.f dv/checkers/dbf_pmr_sva.sv \
		dv/unit/pmr/tb_dbf_pmr.sv $(abspath dv/unit/pmr/dbf_regs_check.c) \
		-CFLAGS -I$(abspath sw/include) -CFLAGS -Wall -CFLAGS -Werror \
		--Mdir $(BUILD)/pmr -o sim >$(BUILD)/pmr.build.log 2>&1 \
		|| (tail -n 40 $(BUILD)/pmr.build.log; exit 1)

result-pmr result-pmr_reset_off: $(BUILD)/pmr/sim

.PHONY: test-pmr test-pmr_reset_off
test-pmr: $(BUILD)/pmr/sim
	$(BUILD)/pmr/sim $(COVERAGE_RUN) +verilator+seed+11 +verilator+rand+reset+2

test-pmr_reset_off: $(BUILD)/pmr/sim
	$(BUILD)/pmr/sim $(COVERAGE_RUN) +verilator+seed+11 +verilator+rand+reset+2 +reset_off
