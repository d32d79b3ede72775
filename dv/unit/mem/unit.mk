TESTS += mem_full mem_reduced

MEM_TB_SRCS := dv/unit/mem/tb_mem_pkg.sv dv/unit/mem/tb_mem_axi_slave.sv dv/unit/mem/tb_mem.sv \
	dv/checkers/dbf_axi4_sva.sv dv/unit/mem/tb_mem_queue_sva.sv dv/unit/mem/tb_mem_binds.sv
MEM_TB_DEPS := rtl/common/common.f rtl/mem/mem.f $(wildcard rtl/common/*.v) $(wildcard rtl/mem/*.v) \
	dv/checkers/dbf_lib_sva.sv dv/checkers/dbf_mem_sva.sv $(MEM_TB_SRCS)

# $(1) test name, $(2) lanes, $(3) bank depth
define mem_unit_test
result-$(1): $(BUILD)/$(1)/sim

$(BUILD)/$(1)/sim: $(MEM_TB_DEPS)
	@mkdir -p $(BUILD)/$(1)
	$$(VERILATOR_SIM) -j 2 --top-module tb_mem -GLANES=$(2) -GBANK_DEPTH=$(3) \
		-f rtl/common/common.f -f rtl/mem/mem.f dv/checkers/dbf_lib_sva.sv dv/checkers/dbf_mem_sva.sv \
		$(MEM_TB_SRCS) --Mdir $(BUILD)/$(1) -o sim >$(BUILD)/$(1).build.log 2>&1 \
		|| (tail -n 40 $(BUILD)/$(1).build.log; exit 1)

.PHONY: test-$(1)
test-$(1): $(BUILD)/$(1)/sim
	$(BUILD)/$(1)/sim $$(COVERAGE_RUN) +verilator+rand+reset+2 +verilator+seed+11
endef

# further tests on the simulator of a size: $(1) test name, $(2) simulator, $(3) test argument
define mem_unit_case
TESTS += $(1)
result-$(1): $(BUILD)/$(2)/sim

.PHONY: test-$(1)
test-$(1): $(BUILD)/$(2)/sim
	$(BUILD)/$(2)/sim $$(COVERAGE_RUN) +verilator+rand+reset+2 +verilator+seed+11 +test=$(3)
endef

$(eval $(call mem_unit_test,mem_full,256,2048))
$(eval $(call mem_unit_test,mem_reduced,16,256))
$(eval $(call mem_unit_case,mem_interleave_reduced,mem_reduced,interleave))
$(eval $(call mem_unit_case,mem_order_reduced,mem_reduced,order))
$(eval $(call mem_unit_case,mem_drain_reduced,mem_reduced,drain))
$(eval $(call mem_unit_case,mem_ring_reduced,mem_reduced,ring))
$(eval $(call mem_unit_case,mem_interleave_full,mem_full,interleave))
$(eval $(call mem_unit_case,mem_order_full,mem_full,order))
$(eval $(call mem_unit_case,mem_drain_full,mem_full,drain))
$(eval $(call mem_unit_case,mem_ring_full,mem_full,ring))
$(eval $(call mem_unit_case,mem_interleave_rate_full,mem_full,rate))
$(eval $(call mem_unit_case,failed_store_queued_reduced,mem_reduced,failed_store_queued))
$(eval $(call mem_unit_case,failed_store_queued_full,mem_full,failed_store_queued))
$(eval $(call mem_unit_case,failed_store_window_reduced,mem_reduced,failed_store_window))
$(eval $(call mem_unit_case,failed_store_window_full,mem_full,failed_store_window))

# the memory-unit rule of the top-level invariant checker, fed report orders directly
TESTS += mem_report_order
MEM_ORDER_CHECK_SRCS := dv/top/dbf_tb_pkg.sv dv/checkers/dbf_invariants_sva.sv dv/unit/mem/tb_mem_report_order.sv

result-mem_report_order: $(BUILD)/mem_report_order/sim

$(BUILD)/mem_report_order/sim: $(MEM_ORDER_CHECK_SRCS) rtl/include/dbf_defs.vh
	@mkdir -p $(BUILD)/mem_report_order
	$(VERILATOR_SIM) -j 2 --top-module tb_mem_report_order $(MEM_ORDER_CHECK_SRCS) \
		--Mdir $(BUILD)/mem_report_order -o sim >$(BUILD)/mem_report_order.build.log 2>&1 \
		|| (tail -n 40 $(BUILD)/mem_report_order.build.log; exit 1)

# Each forbidden order fires the checker once, so the error limit is raised to let the run go on.
.PHONY: test-mem_report_order
test-mem_report_order: $(BUILD)/mem_report_order/sim
	$(BUILD)/mem_report_order/sim $(COVERAGE_RUN) +verilator+error+limit+100
