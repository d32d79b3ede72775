TESTS += xch_reduced xch_full

XCH_SRCS := $(shell grep -hv '^+' rtl/common/common.f rtl/xch/xch.f 2>/dev/null)
XCH_TB_FILES := dv/checkers/dbf_lib_sva.sv dv/checkers/dbf_axis_sva.sv dv/checkers/dbf_xch_sva.sv \
	$(shell cat dv/unit/common/tb_unit.f) dv/unit/xch/tb_xch_spm.sv dv/unit/xch/tb_xch_link.sv dv/unit/xch/tb_xch_side.sv \
	dv/unit/xch/tb_xch.sv
XCH_TB_DEPS := rtl/common/common.f rtl/xch/xch.f $(XCH_SRCS) rtl/top/dbf_xch_fwd.v dv/unit/common/tb_unit.f \
	$(XCH_TB_FILES)

# xch_<size>: lanes, bank depth, random transfers, seeds
define xch_unit_test
result-$(1): $(BUILD)/$(1)/sim

$(BUILD)/$(1)/sim: $(XCH_TB_DEPS)
	mkdir -p $(BUILD)
	$$(VERILATOR_SIM) -j 2 --top-module tb_xch -GLANES=$(2) -GBANK_DEPTH=$(3) \
		-GRANDOM_TRANSFERS=$(4) -f rtl/common/common.f -f rtl/xch/xch.f rtl/top/dbf_xch_fwd.v \
		$(XCH_TB_FILES) --Mdir $(BUILD)/$(1) -o sim >$(BUILD)/$(1).build.log 2>&1 \
		|| (tail -n 40 $(BUILD)/$(1).build.log; exit 1)

.PHONY: test-$(1)
test-$(1): $(BUILD)/$(1)/sim
	set -e; for seed in $(5); do $(BUILD)/$(1)/sim $$(COVERAGE_RUN) +seed=$$$$seed; done
endef

$(eval $(call xch_unit_test,xch_reduced,16,256,60,1 2 3 4))
$(eval $(call xch_unit_test,xch_full,256,32768,12,1))

.PHONY: test-xch
test-xch: test-xch_reduced test-xch_full
