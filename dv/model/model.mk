# Reference model: self-tests and the library the testbench can load

REFMODEL_DIR := $(ROOT)/dv/model
REFMODEL_BUILD := $(BUILD)/model
REFMODEL_SOURCES := $(addprefix $(REFMODEL_DIR)/,kn_genome.c kn_sais.c kn_index.c kn_search.c kn_dpi.c kn_bwa.c)
REFMODEL_HEADERS := $(addprefix $(REFMODEL_DIR)/,kn_model.h kn_model_int.h kn_bwa.h)
REFMODEL_CC ?= cc
REFMODEL_CFLAGS := -std=c99 -O2 -Wall -Wextra -Werror
REFMODEL_GROUPS := index search smem reseed
REFMODEL_LIB := $(REFMODEL_BUILD)/libkn_model.so

export KN_MODEL_CACHE ?= $(REFMODEL_BUILD)/cache

TOP_TESTS += $(addprefix test-model-,$(REFMODEL_GROUPS))

# Each test compiles its own copy inside the run, so a build error fails
# that test instead of stopping make.
$(addprefix test-model-,$(REFMODEL_GROUPS)): test-model-%:
	@$(RUN_TEST) $(BUILD)/test/$@ $@ $(TEST_TIMEOUT) -- sh -c \
	  '$(REFMODEL_CC) $(REFMODEL_CFLAGS) -o model_test $(REFMODEL_DIR)/model_test.c \
	  $(REFMODEL_SOURCES) && ./model_test $*'

$(REFMODEL_LIB): $(REFMODEL_SOURCES) $(REFMODEL_HEADERS)
	@mkdir -p $(REFMODEL_BUILD)
	$(REFMODEL_CC) $(REFMODEL_CFLAGS) -fPIC -shared -o $@ $(REFMODEL_SOURCES)

# The plain BWA-MEM rounds against the model. The second build takes a copy of
# kn_bwa.c without the per-search clear of the containment test, a deliberate
# test bug that keeps the read's last output. It must lose the re-seed match of a
# read that matches once and holds a repeated stretch in its middle.
KEEP_LAST_LINE := state->last_start = KN_MAX_LEN + 1;
TOP_TESTS += test-model-bwa

test-model-bwa:
	@$(RUN_TEST) $(BUILD)/test/$@ $@ $(TEST_TIMEOUT) -- sh -c \
	  '$(REFMODEL_CC) $(REFMODEL_CFLAGS) -o bwa_test $(REFMODEL_DIR)/bwa_test.c \
	  $(REFMODEL_SOURCES) && ./bwa_test && \
	  test "$$(grep -c "$(KEEP_LAST_LINE)" $(REFMODEL_DIR)/kn_bwa.c)" = 1 && \
	  sed "/$(KEEP_LAST_LINE)/d" $(REFMODEL_DIR)/kn_bwa.c > kn_bwa_keep_last.c && \
	  $(REFMODEL_CC) $(REFMODEL_CFLAGS) -I$(REFMODEL_DIR) -o bwa_test_keep_last \
	  $(REFMODEL_DIR)/bwa_test.c $(filter-out %/kn_bwa.c,$(REFMODEL_SOURCES)) \
	  kn_bwa_keep_last.c && ./bwa_test_keep_last keep-last'

.PHONY: model-lib test-model-bwa $(addprefix test-model-,$(REFMODEL_GROUPS))
model-lib: $(REFMODEL_LIB)
