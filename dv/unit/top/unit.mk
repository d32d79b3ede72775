TESTS += stream_switch

$(BUILD)/stream_switch/sim: rtl/top/dbf_stream_switch.v dv/unit/top/tb_stream_switch.sv rtl/common/common.f \
	$(COMMON_SRCS) dv/checkers/dbf_lib_sva.sv dv/checkers/dbf_stream_switch_sva.sv
	@mkdir -p $(BUILD)
	$(VERILATOR_SIM) -j 2 --top-module tb_stream_switch -f rtl/common/common.f \
		rtl/top/dbf_stream_switch.v dv/checkers/dbf_lib_sva.sv dv/checkers/dbf_stream_switch_sva.sv \
		dv/unit/top/tb_stream_switch.sv \
		--Mdir $(BUILD)/stream_switch -o sim >$(BUILD)/stream_switch.build.log 2>&1 \
		|| (tail -n 40 $(BUILD)/stream_switch.build.log; exit 1)

result-stream_switch: $(BUILD)/stream_switch/sim

.PHONY: test-stream_switch
test-stream_switch: $(BUILD)/stream_switch/sim
	$(BUILD)/stream_switch/sim $(COVERAGE_RUN) +verilator+seed+7 +verilator+rand+reset+2
