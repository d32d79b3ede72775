MODEL_CC ?= gcc
MODEL_CFLAGS := -std=c99 -O2 -Wall -Wextra -pedantic -fPIC
MODEL_SOURCES := dv/model/dbf_model.c dv/model/dbf_keccak.c
MODEL_HEADERS := dv/model/dbf_model.h dv/model/dbf_model_int.h

TESTS += model_check

$(BUILD)/model_check/libdbf_model.so: $(MODEL_SOURCES) $(MODEL_HEADERS)
	@mkdir -p $(dir $@)
	$(MODEL_CC) $(MODEL_CFLAGS) -shared -o $@ $(MODEL_SOURCES)

$(BUILD)/model_check/fuzz_model: dv/model/check/fuzz_model.c $(MODEL_SOURCES) $(MODEL_HEADERS)
	@mkdir -p $(dir $@)
	$(MODEL_CC) -std=c99 -O1 -g -Wall -Wextra -pedantic -fsanitize=address,undefined \
		-fno-sanitize-recover=all -Idv/model -o $@ dv/model/check/fuzz_model.c $(MODEL_SOURCES)

.PHONY: test-model_check
test-model_check: $(BUILD)/model_check/libdbf_model.so $(BUILD)/model_check/fuzz_model
	$(BUILD)/model_check/fuzz_model
	$(PYTHON) dv/model/check/check_model.py --lib $<

MODEL_DPI_DIR := $(BUILD)/model_dpi
MODEL_DPI_INCLUDE = $(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd

TESTS += model_dpi

$(MODEL_DPI_DIR)/libdbf_model_dpi.a: $(MODEL_SOURCES) $(MODEL_HEADERS) dv/model/dbf_model_dpi.c
	@mkdir -p $(MODEL_DPI_DIR)/lib
	$(MODEL_CC) $(MODEL_CFLAGS) -c -o $(MODEL_DPI_DIR)/lib/dbf_model.o dv/model/dbf_model.c
	$(MODEL_CC) $(MODEL_CFLAGS) -c -o $(MODEL_DPI_DIR)/lib/dbf_keccak.o dv/model/dbf_keccak.c
	$(MODEL_CC) $(MODEL_CFLAGS) -I$(MODEL_DPI_INCLUDE) -Idv/model -c \
		-o $(MODEL_DPI_DIR)/lib/dbf_model_dpi.o dv/model/dbf_model_dpi.c
	rm -f $@
	ar rcs $@ $(MODEL_DPI_DIR)/lib/dbf_model.o $(MODEL_DPI_DIR)/lib/dbf_keccak.o \
		$(MODEL_DPI_DIR)/lib/dbf_model_dpi.o

# every check widens its operands to 64 bits on purpose
$(MODEL_DPI_DIR)/obj/Vtb_model_dpi: $(MODEL_DPI_DIR)/libdbf_model_dpi.a dv/model/dbf_model_pkg.sv \
		dv/model/dpi/tb_model_dpi.sv
	$(VERILATOR) --binary -Wall -Wno-WIDTHEXPAND --top-module tb_model_dpi -Mdir $(MODEL_DPI_DIR)/obj \
		dv/model/dbf_model_pkg.sv dv/model/dpi/tb_model_dpi.sv $(abspath $<)

.PHONY: test-model_dpi
test-model_dpi: $(MODEL_DPI_DIR)/obj/Vtb_model_dpi
	$<
