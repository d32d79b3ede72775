BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 3600
export TMPDIR ?= /tmp

# compiler cache for the many simulator builds that share most of their code
export OBJCACHE ?= $(shell command -v ccache 2>/dev/null)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

# Absolute paths inside the tree are hashed as relative ones, so that the
# mutant rows, each built in its own copy of the tree, share cached objects.
export CCACHE_BASEDIR ?= $(CURDIR)

# One CI run stores an estimated 2.2 GB, about 25 MB for each unit simulator and
# mutant row, and a larger cache would only keep objects of older trees.
export CCACHE_MAXSIZE ?= 4G

RTL_FULL_PARAMS :=
RTL_REDUCED_PARAMS := -GLANES=16 -GBANK_DEPTH=256 -GARRAY_ROWS=4 -GARRAY_COLS=16 -GROWREG_DEPTH=512
# hot code at -O1, and the code that runs once without optimization as Verilator's own default
VERILATOR_SIM_PLAIN := $(VERILATOR) --binary --timing --assert -Wno-fatal -Irtl/include -O2 \
	--MAKEFLAGS OPT_FAST=-O1 --x-assign unique --x-initial unique

# COVERAGE=1 instruments the reduced-size simulators, and each of their runs writes its own data file
COVERAGE ?= 0
ifeq ($(COVERAGE),1)
VERILATOR_SIM := $(VERILATOR_SIM_PLAIN) --coverage-line --coverage-user dv/coverage/testbench.vlt
COVERAGE_RUN = +verilator+coverage+file+$(abspath $(BUILD))/coverage/$(@:test-%=%).$$(date +%s%N).dat
else
VERILATOR_SIM := $(VERILATOR_SIM_PLAIN)
COVERAGE_RUN =
endif

TESTS :=
LONG_TESTS :=
UNIT_MUTANT_TESTS :=

.PHONY: all ci lint test long elab mutants coverage clean
all: lint test elab formal

# the CI checks, with the test count last
ci:
	BUILD=$(BUILD) scripts/ci.sh

# The CI stages run as jobs of one make. The test stage builds every simulator
# as a job of its own, the two top-level ones first, while the mutants and the
# shorter checks fill the other slots. A failed stage leaves the others running,
# and scripts/ci.sh reports it.
CI_STAGES := test elab-full mutants lint elab-reduced formal coverage
.PHONY: ci-stages $(addprefix ci-,$(CI_STAGES))
ci-stages: $(addprefix ci-,$(CI_STAGES))

ci-coverage: ci-test

ci-elab-full ci-mutants ci-lint ci-elab-reduced ci-formal ci-test ci-coverage: ci-%:
	-@BUILD=$(BUILD) scripts/ci.sh --stage $* $(MAKE) -s $*

include $(wildcard dv/unit/*/unit.mk)
include $(wildcard dv/top/top.mk)
include $(wildcard dv/model/model.mk)
include $(wildcard syn/syn.mk)
include $(wildcard dv/gate/gate.mk)
include $(wildcard syn/pnr.mk)
include $(wildcard syn/eqy/eqy.mk)
include $(wildcard dv/formal/formal.mk)
include $(wildcard dv/formal/sby.mk)
include $(wildcard dv/coverage/coverage.mk)

# The tests whose simulator and run take longest start first, so that none of
# them starts last. A test's simulator is a prerequisite of its result, so the
# first full-size and reduced-size top-level tests start both top-level builds.
TEST_FIRST := top_kxu_rate top_ntt_throughput top_keyexp top_size_change top_outstanding \
	top_corner_moduli top_smoke spm_full cp_random_full ntt_full kxu_full xch_full ewu_full aut_full mem_full \
	cp_random
ordered = $(foreach name,$(TEST_FIRST),$(filter $(name),$(1))) $(filter-out $(TEST_FIRST),$(1))

test:
	@rm -f $(BUILD)/coverage/*.dat
	@JOBS=$(JOBS) BUILD=$(BUILD) scripts/run_tests.sh $(call ordered,$(TESTS))

# full-size measurements outside CI
long:
	@JOBS=$(JOBS) BUILD=$(BUILD) scripts/run_tests.sh $(call ordered,$(LONG_TESTS))

# one test as a job of the runner, with its log and its verdict holding the wall time
result-%:
	@mkdir -p $(BUILD)/results
	@begin=$$(date +%s); \
	if timeout $(TEST_TIMEOUT) $(MAKE) -s test-$* >$(BUILD)/results/$*.log 2>&1; then \
		verdict=pass; \
	else \
		status=$$?; verdict=fail; \
		[ $$status -ne 124 ] || echo "time-out after $(TEST_TIMEOUT) s" >>$(BUILD)/results/$*.log; \
	fi; \
	echo $$(( $$(date +%s) - begin )) >$(BUILD)/results/$*.$$verdict

# lint: every shipped build through Verilator and slang
LINT_BUILDS := full reduced
lint: $(addprefix lint-verilator-,$(LINT_BUILDS)) $(addprefix lint-slang-,$(LINT_BUILDS))

lint-verilator-full:
	$(VERILATOR) --lint-only -Wall -Irtl/include rtl/lint.vlt -f rtl/dbf_cluster.f \
		--top-module dbf_cluster $(RTL_FULL_PARAMS)

lint-verilator-reduced:
	$(VERILATOR) --lint-only -Wall -Irtl/include rtl/lint.vlt -f rtl/dbf_cluster.f \
		--top-module dbf_cluster $(RTL_REDUCED_PARAMS)

SLANG_REDUCED_PARAMS := $(subst -G,-G ,$(RTL_REDUCED_PARAMS))
lint-slang-full:
	$(SLANG) -q --top dbf_cluster -f rtl/dbf_cluster.f

lint-slang-reduced:
	$(SLANG) -q --top dbf_cluster -f rtl/dbf_cluster.f $(SLANG_REDUCED_PARAMS)

# elab: yosys reads the whole design and checks its netlist
elab: elab-full elab-reduced

elab-full elab-reduced: elab-%:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/$*.log -c scripts/elab.tcl -- $*

# mutants: every row of the table, with one count line over all of them
mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(JOBS) --all

clean:
	rm -rf $(BUILD)
