# Kennet-FMI build, lint and test
#
# Unit tests. Each dv/units/<unit>/unit.mk is included below. It appends its
# test names to UNIT_TESTS and gives one rule per test, which only calls
# SIM_TEST and names no tool:
#
#   UNIT_TESTS += test-occ-basic
#   test-occ-basic:
#   	$(call SIM_TEST,test-occ-basic,dv/units/occ/occ.f,tb_occ,kn_occ,1)
#
# The arguments are the test name, the file list (from the repository root,
# its own paths relative to itself), the testbench top, the module that starts
# from a random state, the seed, and optional extra words such as
# $(call SIM_DEFINE,NAME) or C sources given as $(ROOT)/dv/model/file.c.
# dv/tb/top.mk does the same for TOP_TESTS. A test runs in build/test/<name>/
# and passes only as the verification layout document describes.

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD := $(ROOT)/build
UNIT ?=
TEST_TIMEOUT ?= 1800
MUTANT_JOBS ?= 2
MUTANT_TIMEOUT ?= 600
MUTANT_BASELINE ?=
SYNTH_THREADS ?= 2

include $(ROOT)/tools/tools.mk

RUN_TEST := $(ROOT)/scripts/run_test.sh
KNOWN_FAILURES := $(ROOT)/dv/known_failures.txt
export KN_BUILD_ERROR_REGEX := $(SIM_BUILD_ERROR_REGEX)
export KN_KNOWN_FAILURES := $(KNOWN_FAILURES)

# Simulation test: name, file list, top, random-state module, seed, extra words
SIM_TEST = $(RUN_TEST) $(BUILD)/test/$(strip $(1)) $(strip $(1)) $(TEST_TIMEOUT) -- \
	$(SIM_RUN) $(SIM_FLAGS) $(call SIM_FILELIST,$(ROOT)/$(strip $(2))) \
	$(call SIM_TOP,$(strip $(3))) $(call SIM_SEED,$(strip $(5))) \
	$(call SIM_TWO_STATE,$(strip $(4)),$(strip $(5))) $(6)

# dv/murphi/model.mk sets MODEL_TARGETS, one rule per Murphi run
MODEL_TARGETS :=

UNIT_TESTS :=
TOP_TESTS :=
TESTS_FIRST :=
-include $(sort $(wildcard $(ROOT)/dv/units/*/unit.mk))
-include $(ROOT)/dv/model/model.mk
-include $(ROOT)/dv/tb/top.mk
-include $(ROOT)/dv/tb/probe.mk
-include $(ROOT)/dv/murphi/model.mk
-include $(ROOT)/dv/mutant_proofs/proofs.mk
include $(ROOT)/dv/formal/formal.mk

ALL_TESTS := $(UNIT_TESTS) $(TOP_TESTS)
TEST_ORDER := $(filter $(ALL_TESTS),$(TESTS_FIRST)) $(filter-out $(TESTS_FIRST),$(ALL_TESTS))

.PHONY: all help lint elab test targets synth model mutants mutants-ci mutants-prune \
	print-unit-tests pnr coverage formal ci clean \
	$(ALL_TESTS)

all: lint test elab

help:
	@echo "make lint | elab | test | targets | ci | synth UNIT=kn_occ | mutants UNIT=kn_occ | mutants-ci"
	@echo "make model | coverage | formal | pnr | clean | <test name>"
	@echo "tests: $(ALL_TESTS)"

# Lint of the shipped build and the library
lint:
	@$(ROOT)/scripts/lint.sh $(BUILD)/lint

# Elaboration check of the whole design for latches, loops and bad nets
ELAB_TOP := $(if $(shell grep -s 'kn_top\.v' $(ROOT)/rtl/kn_top.f),kn_top)
MACRO_MODELS := $(sort $(wildcard $(ROOT)/rtl/lib/macros/*.v))
MACRO_NAMES := $(basename $(notdir $(wildcard $(ROOT)/rtl/lib/macros/fake*.v)))

elab:
	@mkdir -p $(BUILD)/elab
	@set -e; cd $(BUILD)/elab; \
	for top in $(or $(ELAB_TOP),kn_fifo kn_skid kn_rr_arb kn_ram_1rw kn_ram_1r1w); do \
	  echo "elab $$top"; \
	  $(call ELAB_LINT,$$top) $(call ELAB_DEFINE,KN_MACROS) \
	    $(foreach model,$(MACRO_MODELS),$(call ELAB_TRUSTED,$(model))) \
	    $(foreach name,$(MACRO_NAMES),$(call ELAB_BLACKBOX,$(name))) \
	    $(call ELAB_FILELIST,$(ROOT)/rtl/kn_top.f) > $$top.log 2>&1 \
	    || { cat $$top.log; echo "elab $$top: FAILED"; exit 1; }; \
	  if grep -qE '$(ELAB_FINDING_REGEX)' $$top.log; then cat $$top.log; echo "elab $$top: FAILED"; exit 1; fi; \
	done; echo "elab: passed"

# Every unit and top-level test, in parallel under make -j
# The model library is built ahead of the tests, because a top-level test
# that waits for it is otherwise started after every test that does not, and
# the longest tests would then run last.
test:
	@rm -rf $(addprefix $(BUILD)/test/,$(addsuffix /result,$(ALL_TESTS)))
	@-$(MAKE) --no-print-directory $(REFMODEL_LIB)
	@-$(MAKE) --no-print-directory -k $(TEST_ORDER)
	@$(ROOT)/scripts/test_summary.sh $(BUILD)/test $(ALL_TESTS)

# The requirement's targets at full size, from the performance runs in dv/tb/top_perf.mk
targets:
	@rm -rf $(addprefix $(BUILD)/test/,$(addsuffix /result,$(TARGET_TESTS)))
	@-$(MAKE) --no-print-directory -k $(TARGET_TESTS)
	@$(ROOT)/scripts/test_summary.sh $(BUILD)/test $(TARGET_TESTS)

# Synthesis of one unit (UNIT=kn_occ) or of kn_top
synth:
	@SYNTH_THREADS=$(SYNTH_THREADS) $(SYNTH_RUN) $(or $(UNIT),kn_top) $(BUILD)/synth/$(or $(UNIT),kn_top) $(SYNTH_PARAMETERS)

# Murphi models, outside CI
model: $(MODEL_TARGETS)
	@$(if $(MODEL_TARGETS),echo "model: done",echo "model: no models found (dv/murphi/model.mk)"; exit 1)

# Mutants: draw a unit's share (EXTRA= more rows, FILE= from one file), or run every row of
# the passing units
mutants:
	@test -n "$(UNIT)" || { echo "mutants: give UNIT=kn_<unit>"; exit 1; }
	@python3 $(ROOT)/scripts/mutants.py draw --unit $(UNIT) $(if $(TEST),--test $(TEST)) \
	  $(if $(EXTRA),--extra $(EXTRA)) $(if $(FILE),--file $(FILE))

mutants-ci:
	@python3 $(ROOT)/scripts/mutants.py run --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) \
	  $(if $(UNIT),--unit $(UNIT)) $(if $(MUTANT_BASELINE),--baseline $(MUTANT_BASELINE))

mutants-prune:
	@python3 $(ROOT)/scripts/mutants.py prune

print-unit-tests:
	@echo $(UNIT_TESTS)

include $(ROOT)/flow/pnr.mk $(ROOT)/dv/netlist/netlist.mk

# Line, branch and cover-point coverage under Verilator
include $(ROOT)/dv/coverage/coverage.mk

# Proofs at small sizes, FORMAL_JOBS at a time
formal:
	@rm -f $(addprefix $(BUILD)/formal/,$(addsuffix .result,$(FORMAL_PROOFS:formal-%=%)))
	@-$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(FORMAL_PROOFS)
	@$(FORMAL_DIR)/summary.sh $(BUILD)/formal $(FORMAL_PROOFS)

# What .ci/run calls after installing
ci:
	@$(ROOT)/scripts/ci.sh

clean:
	rm -rf $(BUILD)
