# Reference model: self-tests and the library the testbench can load

REFMODEL_DIR := $(ROOT)/dv/model
REFMODEL_BUILD := $(BUILD)/model
REFMODEL_SOURCES := $(addprefix $(REFMODEL_DIR)/,kn_genome.c kn_sais.c kn_index.c kn_search.c kn_dpi.c)
REFMODEL_HEADERS := $(addprefix $(REFMODEL_DIR)/,kn_model.h kn_model_int.h)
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

.PHONY: model-lib $(addprefix test-model-,$(REFMODEL_GROUPS))
model-lib: $(REFMODEL_LIB)
