# Line, branch and cover-point coverage: every unit and top-level test under Verilator
#
# make coverage runs the same test rules as make test in a second make whose
# SIM_TEST builds the bench under Verilator (one build per file list, top and
# defines) and runs it in build/coverage/test/<name>/. The runs are merged and
# judged by cov_report.py.

COV_DIR := $(ROOT)/dv/coverage
COV_BUILD := $(BUILD)/coverage
COV_JOBS ?= 8
COV_COMPILE_JOBS ?= 2
# A run's limit is in CPU seconds, because a wall-clock limit fails tests on a
# loaded machine. The wall-clock limits only catch a run that stops using CPU,
# and a test's own limit includes the wait for the build it shares.
COV_RUN_CPU ?= 3600
COV_RUN_TIMEOUT ?= 7200
COV_TIMEOUT ?= 10800
COV_EXCLUSIONS := $(COV_DIR)/exclusions.tsv

# The reference model's self-tests run no RTL. The top-level tests go first
# because their builds are the longest.
COV_TESTS ?= $(filter-out test-model-%,$(TOP_TESTS) $(UNIT_TESTS))

ifdef KN_COVERAGE
# Inside the coverage make: the same rules, built by Verilator
export COV_COMPILE_JOBS COV_RUN_CPU COV_RUN_TIMEOUT
SIM_DEFINE = +define+$(1)
TEST_TIMEOUT := $(COV_TIMEOUT)
export KN_BUILD_ERROR_REGEX := ^coverage build failed
export KN_KNOWN_FAILURES := $(COV_DIR)/known_failures.txt
SIM_TEST = $(RUN_TEST) $(BUILD)/test/$(strip $(1)) $(strip $(1)) $(TEST_TIMEOUT) -- \
	$(COV_DIR)/cov_test.sh $(BUILD) $(ROOT)/$(strip $(2)) $(strip $(3)) \
	"$(strip $(4))" $(strip $(5)) $(6)
endif

.PHONY: coverage coverage-report

coverage:
	@$(COV_DIR)/check_tools.sh
	@rm -rf $(COV_BUILD)/build $(COV_BUILD)/test $(COV_BUILD)/report
	@-$(MAKE) --no-print-directory -k -j$(COV_JOBS) KN_COVERAGE=1 BUILD=$(COV_BUILD) $(COV_TESTS)
	@$(ROOT)/scripts/test_summary.sh $(COV_BUILD)/test $(COV_TESTS) > $(COV_BUILD)/summary.txt; \
	  status=$$?; cat $(COV_BUILD)/summary.txt; \
	  python3 $(COV_DIR)/cov_report.py --root $(ROOT) --runs $(COV_BUILD)/test \
	    --out $(COV_BUILD)/report --exclusions $(COV_EXCLUSIONS) $(COV_TESTS) || status=1; \
	  [ $$status -eq 0 ] && echo "coverage: passed" || { echo "coverage: FAILED"; exit 1; }

# Report again from the runs already in build/coverage
coverage-report:
	@python3 $(COV_DIR)/cov_report.py --root $(ROOT) --runs $(COV_BUILD)/test \
	  --out $(COV_BUILD)/report --exclusions $(COV_EXCLUSIONS) $(COV_TESTS)
