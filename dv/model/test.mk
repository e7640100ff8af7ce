# Standalone C tests of the reference model and the stream decoder.
# Each program prints TEST PASSED and exits 0 when every check holds.

MODEL_TEST_CC ?= gcc
MODEL_TEST_CFLAGS ?= -O2 -Wall -Wextra -std=gnu11
MODEL_TEST_DIR := $(BUILD_DIR)/model-test
MODEL_LIBRARY_C := dv/model/nd_common.c dv/model/nd_decoder.c dv/model/nd_model.c dv/model/nd_scoreboard.c
MODEL_TEST_NAMES := nd_decoder_test nd_model_test

.PHONY: model-test $(addprefix model-test/,$(MODEL_TEST_NAMES))

model-test: $(addprefix model-test/,$(MODEL_TEST_NAMES))
	@dv/mk/summary.sh $(MODEL_TEST_DIR) $(MODEL_TEST_NAMES)

$(addprefix model-test/,$(MODEL_TEST_NAMES)): model-test/%:
	@mkdir -p $(MODEL_TEST_DIR)/bin
	@if $(MODEL_TEST_CC) $(MODEL_TEST_CFLAGS) -o $(MODEL_TEST_DIR)/bin/$* dv/model/test/$*.c $(MODEL_LIBRARY_C) -lm \
	    > $(MODEL_TEST_DIR)/bin/$*.build.log 2>&1; then \
	  dv/mk/run_one.sh $(MODEL_TEST_DIR)/$* 300 "$*" -- $(MODEL_TEST_DIR)/bin/$*; \
	else \
	  mkdir -p $(MODEL_TEST_DIR)/$*; echo "FAIL (build)" > $(MODEL_TEST_DIR)/$*/result; \
	  echo "FAIL   $* (build)"; tail -n 15 $(MODEL_TEST_DIR)/bin/$*.build.log; fi
