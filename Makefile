BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
JOBS ?= $(shell nproc)
export TMPDIR ?= /tmp

RTL_FULL_PARAMS :=
RTL_REDUCED_PARAMS := -GLANES=16 -GBANK_DEPTH=256 -GARRAY_ROWS=4 -GARRAY_COLS=16 -GROWREG_DEPTH=512
VERILATOR_SIM := $(VERILATOR) --binary --timing --assert -Wno-fatal -Irtl/include -O2 \
	-CFLAGS -O1 --x-assign unique --x-initial unique

TESTS :=
UNIT_MUTANT_TESTS :=

.PHONY: all lint test elab mutants clean
all: lint test elab

include $(wildcard dv/unit/*/unit.mk)
include $(wildcard dv/top/top.mk)
include $(wildcard dv/model/model.mk)
include $(wildcard syn/syn.mk)

test:
	@JOBS=$(JOBS) scripts/run_tests.sh $(TESTS)

clean:
	rm -rf $(BUILD)
