MODEL_CC ?= gcc
MODEL_CFLAGS := -std=c99 -O2 -Wall -Wextra -pedantic -fPIC
MODEL_SOURCES := dv/model/dbf_model.c dv/model/dbf_keccak.c
MODEL_HEADERS := dv/model/dbf_model.h dv/model/dbf_model_int.h

TESTS += model_check

$(BUILD)/model_check/libdbf_model.so: $(MODEL_SOURCES) $(MODEL_HEADERS)
	@mkdir -p $(dir $@)
	$(MODEL_CC) $(MODEL_CFLAGS) -shared -o $@ $(MODEL_SOURCES)

.PHONY: test-model_check
test-model_check: $(BUILD)/model_check/libdbf_model.so
	$(PYTHON) dv/model/check/check_model.py --lib $<
