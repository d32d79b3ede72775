TESTS += msa_array msa_array_mid

MSA_ARRAY_SRCS := $(shell grep -hv '^+' rtl/common/common.f rtl/msa/msa_array.f 2>/dev/null)
MSA_ARRAY_TB_DEPS := rtl/common/common.f rtl/msa/msa_array.f $(MSA_ARRAY_SRCS) \
	dv/checkers/dbf_msa_array_sva.sv dv/unit/msa_array/tb_msa_array.sv \
	dv/unit/msa_array/msa_array.vlt

# msa_array_<size>: rows, columns, random tiles, seeds
define msa_array_test
result-$(1): $(BUILD)/$(1)/sim

$(BUILD)/$(1)/sim: $(MSA_ARRAY_TB_DEPS)
	mkdir -p $(BUILD)
	$$(VERILATOR_SIM) -j 2 --top-module tb_msa_array -GROWS=$(2) -GCOLS=$(3) -GTILES=$(4) \
		dv/unit/msa_array/msa_array.vlt -f rtl/common/common.f -f rtl/msa/msa_array.f \
		dv/checkers/dbf_msa_array_sva.sv dv/unit/msa_array/tb_msa_array.sv \
		--Mdir $(BUILD)/$(1) -o sim >$(BUILD)/$(1).build.log 2>&1 \
		|| (tail -n 40 $(BUILD)/$(1).build.log; exit 1)

.PHONY: test-$(1)
test-$(1): $(BUILD)/$(1)/sim
	set -e; for seed in $(5); do \
		$(BUILD)/$(1)/sim $$(COVERAGE_RUN) +seed=$$$$seed +verilator+seed+$$$$seed +verilator+rand+reset+2; done
endef

$(eval $(call msa_array_test,msa_array,4,16,240,1 2 3 4))
$(eval $(call msa_array_test,msa_array_mid,8,32,120,1 2))

# the full column count fills the split-line RAMs, and the full size ends its
# longest split lines in flops; these two stay outside TESTS because their
# builds take minutes
$(eval $(call msa_array_test,msa_array_wide,4,128,40,1))
$(eval $(call msa_array_test,msa_array_full,16,128,12,1))
