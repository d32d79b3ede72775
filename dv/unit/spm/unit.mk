TESTS += spm spm_full

SPM_SRCS := rtl/spm/spm.f $(shell grep -v '^+' rtl/spm/spm.f 2>/dev/null)
SPM_TB_DEPS := rtl/common/common.f $(COMMON_SRCS) $(SPM_SRCS) dv/checkers/dbf_lib_sva.sv dv/checkers/dbf_spm_sva.sv \
	dv/unit/spm/tb_spm.sv

$(BUILD)/spm/sim: $(SPM_TB_DEPS)
	@mkdir -p $(BUILD)/spm
	$(VERILATOR_SIM) -j 2 --top-module tb_spm -f rtl/common/common.f -f rtl/spm/spm.f \
		dv/checkers/dbf_lib_sva.sv dv/checkers/dbf_spm_sva.sv dv/unit/spm/tb_spm.sv --Mdir $(BUILD)/spm -o sim \
		>$(BUILD)/spm.build.log 2>&1 || (tail -n 40 $(BUILD)/spm.build.log; exit 1)

$(BUILD)/spm_full/sim: $(SPM_TB_DEPS) dv/unit/spm/full.vlt
	@mkdir -p $(BUILD)/spm_full
	$(VERILATOR_SIM) -j 2 --top-module tb_spm -GLANES=256 -GBANK_DEPTH=32768 \
		-GRANDOM_CYCLES=4000 -GROW_SPAN=16 dv/unit/spm/full.vlt \
		-f rtl/common/common.f -f rtl/spm/spm.f dv/checkers/dbf_lib_sva.sv dv/checkers/dbf_spm_sva.sv \
		dv/unit/spm/tb_spm.sv --Mdir $(BUILD)/spm_full -o sim \
		>$(BUILD)/spm_full.build.log 2>&1 || (tail -n 40 $(BUILD)/spm_full.build.log; exit 1)

result-spm: $(BUILD)/spm/sim
result-spm_full: $(BUILD)/spm_full/sim

.PHONY: test-spm test-spm_full
test-spm: $(BUILD)/spm/sim
	$(BUILD)/spm/sim $(COVERAGE_RUN) +verilator+seed+7 +verilator+rand+reset+2

test-spm_full: $(BUILD)/spm_full/sim
	$(BUILD)/spm_full/sim $(COVERAGE_RUN) +verilator+seed+7 +verilator+rand+reset+2
