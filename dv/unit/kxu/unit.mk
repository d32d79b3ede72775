TESTS += kxu_reduced kxu_full

KXU_SRCS := $(shell grep -hv '^+' rtl/common/common.f rtl/kxu/kxu.f 2>/dev/null)
KXU_TB_DEPS := rtl/common/common.f rtl/kxu/kxu.f $(KXU_SRCS) dv/checkers/dbf_lib_sva.sv \
	dv/checkers/dbf_kxu_sva.sv dv/unit/common/tb_unit.f $(shell cat dv/unit/common/tb_unit.f) \
	dv/unit/common/tb_unit_ports.svh \
	dv/unit/kxu/tb_kxu.sv dv/unit/kxu/kxu.vlt dv/unit/kxu/kxu_ref.c \
	dv/model/dbf_keccak.c $(wildcard dv/model/*.h)

# the reference is C, which the simulator build would compile as C++, so it is archived first
define kxu_unit_test
result-$(1): $(BUILD)/$(1)/sim

$(BUILD)/$(1)_ref/libkxu_ref.a: dv/unit/kxu/kxu_ref.c dv/model/dbf_keccak.c $(wildcard dv/model/*.h)
	@mkdir -p $(BUILD)/$(1)_ref
	cd $(BUILD)/$(1)_ref && for source in dv/unit/kxu/kxu_ref.c dv/model/dbf_keccak.c; do \
		$(CC) -O2 -I$(CURDIR)/dv/model -c $(CURDIR)/$$$$source || exit 1; done
	rm -f $$@
	ar rcs $$@ $(BUILD)/$(1)_ref/*.o

$(BUILD)/$(1)/sim: $(KXU_TB_DEPS) $(BUILD)/$(1)_ref/libkxu_ref.a
	@mkdir -p $(BUILD)
	$$(VERILATOR_SIM) -j 2 --top-module tb_kxu -Idv/unit/common -GLANES=$(2) -GBANK_DEPTH=$(3) \
		-GRANDOM_INSTRUCTIONS=$(4) dv/unit/kxu/kxu.vlt -f rtl/common/common.f -f rtl/kxu/kxu.f \
		dv/checkers/dbf_lib_sva.sv dv/checkers/dbf_kxu_sva.sv -f dv/unit/common/tb_unit.f \
		dv/unit/kxu/tb_kxu.sv \
		$(abspath $(BUILD)/$(1)_ref/libkxu_ref.a) \
		--Mdir $(BUILD)/$(1) -o sim >$(BUILD)/$(1).build.log 2>&1 \
		|| (tail -n 40 $(BUILD)/$(1).build.log; exit 1)

.PHONY: test-$(1)
test-$(1): $(BUILD)/$(1)/sim
	$(PYTHON) dv/unit/kxu/shake_rows.py --lanes $(2) --out $(BUILD)/$(1)/shake_rows.txt
	set -e; for seed in $(5); do \
		$(BUILD)/$(1)/sim $$(COVERAGE_RUN) +seed=$$$$seed +vectors=$(BUILD)/$(1)/shake_rows.txt; done
endef

$(eval $(call kxu_unit_test,kxu_reduced,16,256,300,1 2 3))
$(eval $(call kxu_unit_test,kxu_full,256,32768,24,1))
