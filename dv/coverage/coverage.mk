# The mode file is rewritten only when COVERAGE changes, so that every simulator is rebuilt then.
# A new one is dated to the epoch to leave existing plain builds alone.
COVERAGE_MODE := $(BUILD)/coverage/mode
COVERAGE_SIMS := $(patsubst %,$(BUILD)/%/sim,$(filter-out top_% %_full,$(TESTS) $(LONG_TESTS)) top_reduced cp_reduced)
$(shell mkdir -p $(BUILD)/coverage; \
	[ -e $(COVERAGE_MODE) ] || { echo 0 >$(COVERAGE_MODE); touch -d @0 $(COVERAGE_MODE); }; \
	echo $(COVERAGE) | cmp -s - $(COVERAGE_MODE) || echo $(COVERAGE) >$(COVERAGE_MODE))
$(COVERAGE_SIMS): $(COVERAGE_MODE)

# Coverage is taken at the reduced size only. Instrumented, the full-size unit
# simulators took longer to build than any other, so they stay plain.
COVERAGE_PLAIN_SIMS := $(patsubst %,$(BUILD)/%/sim,$(filter-out top_%,$(filter %_full,$(TESTS) $(LONG_TESTS))))
$(COVERAGE_PLAIN_SIMS): VERILATOR_SIM := $(VERILATOR_SIM_PLAIN)

coverage:
	$(PYTHON) scripts/coverage.py --data $(BUILD)/coverage --exclusions dv/coverage/exclusions.txt
