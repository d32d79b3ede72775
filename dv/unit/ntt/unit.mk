TESTS += ntt ntt_full

NTT_SRCS := rtl/ntt/ntt.f $(shell grep -v '^+' rtl/ntt/ntt.f 2>/dev/null)
NTT_TB_DEPS := rtl/common/common.f $(COMMON_SRCS) $(NTT_SRCS) dv/checkers/dbf_lib_sva.sv dv/checkers/dbf_ntt_sva.sv \
	dv/unit/ntt/tb_ntt.sv dv/unit/ntt/ntt_ref.c
NTT_TB_FILES := -f rtl/common/common.f -f rtl/ntt/ntt.f dv/checkers/dbf_lib_sva.sv dv/checkers/dbf_ntt_sva.sv \
	dv/unit/ntt/tb_ntt.sv dv/unit/ntt/ntt_ref.c

$(BUILD)/ntt/sim: $(NTT_TB_DEPS)
	@mkdir -p $(BUILD)/ntt
	$(VERILATOR_SIM) -j 2 --top-module tb_ntt -GLANES=16 -GBANK_DEPTH=256 $(NTT_TB_FILES) \
		--Mdir $(BUILD)/ntt -o sim >$(BUILD)/ntt.build.log 2>&1 \
		|| (tail -n 40 $(BUILD)/ntt.build.log; exit 1)

$(BUILD)/ntt_full/sim: $(NTT_TB_DEPS) dv/unit/ntt/full.vlt
	@mkdir -p $(BUILD)/ntt_full
	$(VERILATOR_SIM) -j 2 --top-module tb_ntt -GLANES=256 -GBANK_DEPTH=32768 -GSTREAM_JOBS=12 \
		-GFIGURES=1 dv/unit/ntt/full.vlt $(NTT_TB_FILES) --Mdir $(BUILD)/ntt_full -o sim \
		>$(BUILD)/ntt_full.build.log 2>&1 || (tail -n 40 $(BUILD)/ntt_full.build.log; exit 1)

result-ntt: $(BUILD)/ntt/sim
result-ntt_full: $(BUILD)/ntt_full/sim

.PHONY: test-ntt test-ntt_full
test-ntt: $(BUILD)/ntt/sim
	$(BUILD)/ntt/sim $(COVERAGE_RUN) +verilator+seed+1

test-ntt_full: $(BUILD)/ntt_full/sim
	$(BUILD)/ntt_full/sim $(COVERAGE_RUN) +verilator+seed+1
