TESTS += msa_reduced

# the full-size figures of the array unit, outside CI
LONG_TESTS += msa_full

MSA_SRCS := $(shell grep -hv '^[+-]' rtl/common/common.f rtl/msa/msa.f 2>/dev/null)
MSA_TB_DEPS := rtl/common/common.f rtl/msa/msa.f $(MSA_SRCS) dv/checkers/dbf_lib_sva.sv dv/checkers/dbf_msa_sva.sv \
	dv/checkers/dbf_msa_array_sva.sv dv/unit/common/tb_unit.f $(shell cat dv/unit/common/tb_unit.f) \
	dv/unit/common/tb_unit_ports.svh \
	dv/unit/msa/tb_msa.sv dv/unit/msa/msa.vlt

# msa_<size>: lanes, bank depth, array rows, array columns, row register depth, random
# instructions, stream instructions, seeds
define msa_unit_test
result-$(1): $(BUILD)/$(1)/sim

$(BUILD)/$(1)/sim: $(MSA_TB_DEPS)
	mkdir -p $(BUILD)
	$$(VERILATOR_SIM) -j 2 --top-module tb_msa -Idv/unit/common -GLANES=$(2) -GBANK_DEPTH=$(3) -GARRAY_ROWS=$(4) \
		-GARRAY_COLS=$(5) -GROWREG_DEPTH=$(6) -GRANDOM_INSTRUCTIONS=$(7) \
		-GSTREAM_INSTRUCTIONS=$(8) dv/unit/msa/msa.vlt -f rtl/common/common.f -f rtl/msa/msa.f \
		dv/checkers/dbf_lib_sva.sv dv/checkers/dbf_msa_array_sva.sv dv/checkers/dbf_msa_sva.sv \
		-f dv/unit/common/tb_unit.f \
		dv/unit/msa/tb_msa.sv \
		--Mdir $(BUILD)/$(1) -o sim >$(BUILD)/$(1).build.log 2>&1 \
		|| (tail -n 40 $(BUILD)/$(1).build.log; exit 1)

.PHONY: test-$(1)
test-$(1): $(BUILD)/$(1)/sim
	set -e; for seed in $(9); do $(BUILD)/$(1)/sim $$(COVERAGE_RUN) +seed=$$$$seed; done
endef

$(eval $(call msa_unit_test,msa_reduced,16,256,4,16,512,200,8,1 2 3))
$(eval $(call msa_unit_test,msa_full,256,32768,16,128,8192,12,4,1))
