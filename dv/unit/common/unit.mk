TESTS += mont_mul barrett_mul_add mod_arith fifo skid lib_misc

COMMON_SRCS := $(shell cat rtl/common/common.f 2>/dev/null | grep -v '^+')
COMMON_TB_DEPS := rtl/common/common.f $(COMMON_SRCS) dv/checkers/dbf_lib_sva.sv \
	dv/unit/common/tb_unit_pkg.sv

define common_unit_test
result-$(1): $(BUILD)/$(1)/sim

$(BUILD)/$(1)/sim: $(COMMON_TB_DEPS) dv/unit/common/$(2)
	$$(VERILATOR_SIM) -j 2 --top-module $(3) -f rtl/common/common.f dv/checkers/dbf_lib_sva.sv \
		dv/unit/common/tb_unit_pkg.sv dv/unit/common/$(2) --Mdir $(BUILD)/$(1) -o sim >$(BUILD)/$(1).build.log 2>&1 \
		|| (tail -n 40 $(BUILD)/$(1).build.log; exit 1)

.PHONY: test-$(1)
test-$(1): $(BUILD)/$(1)/sim
	$(BUILD)/$(1)/sim $$(COVERAGE_RUN)
endef

$(eval $(call common_unit_test,mont_mul,tb_mont_mul.sv,tb_mont_mul))
$(eval $(call common_unit_test,barrett_mul_add,tb_barrett_mul_add.sv,tb_barrett_mul_add))
$(eval $(call common_unit_test,mod_arith,tb_mod_arith.sv,tb_mod_arith))
$(eval $(call common_unit_test,fifo,tb_stream.sv,tb_fifo))
$(eval $(call common_unit_test,skid,tb_stream.sv,tb_skid))
$(eval $(call common_unit_test,lib_misc,tb_lib_misc.sv,tb_lib_misc))
