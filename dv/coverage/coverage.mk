# Line, branch and cover-point coverage under Verilator
#
# make coverage runs every unit test and the top-level tests of COV_TOP_TESTS
# through the same test rules as make test, in a second make whose SIM_TEST
# builds the bench under Verilator and runs it in build/coverage/test/<name>/.
# make coverage-all runs every top-level test instead. The runs are merged and
# judged by cov_report.py.

COV_DIR := $(ROOT)/dv/coverage
COV_BUILD := $(BUILD)/coverage
COV_JOBS ?= 6
COV_COMPILE_JOBS ?= 3
COV_BUILD_SLOTS ?= 2
# A run's limit is in CPU seconds, because a wall-clock limit fails tests on a
# loaded machine. The wall-clock limits only catch a run that stops using CPU,
# and a test's own limit includes the wait for the build it shares.
COV_RUN_CPU ?= 3600
COV_RUN_TIMEOUT ?= 7200
COV_TIMEOUT ?= 10800
COV_EXCLUSIONS := $(COV_DIR)/exclusions.tsv

# Top-level tests of make coverage. All but two are TB_SMALL tests, which
# share one build, and the three full-size tests share the other build at the
# coverage size. Together they reach every cover point of the top level and
# the figures of all top-level tests within a few lines. Left out are the
# long runs (counters, full-batch, the random and perf runs) and tests that
# repeat a path already in the list.
COV_TOP_TESTS := \
	test-top-index-regs \
	test-top-locate-cap \
	test-top-cover-stall \
	test-top-cpl-credit \
	test-top-reset \
	test-top-locate-abort \
	test-top-rings \
	test-top-locate-meet \
	test-top-locate-err-sample \
	test-top-smem \
	test-top-err-result-write \
	test-top-cpl-write-error \
	test-top-err-bucket \
	test-top-locate-shift7 \
	test-top-backpressure \
	test-top-err-kmer \
	test-top-locate-overflow \
	test-top-bucket-edge \
	test-top-lengths \
	test-top-cover-epochs \
	test-top-locate-palindrome \
	test-top-locate-sentinel \
	test-top-err-read-data \
	test-top-sentinel \
	test-top-desc-fault \
	test-top-locate-boundary \
	test-top-err-length \
	test-top-cover-format \
	test-top-err-desc \
	test-top-locate-sample-edge \
	test-top-locate-sample-edge-high \
	test-top-single \
	test-top-single-full \
	test-top-cover-epochs-full \
	test-top-locate-meet-full

# Run order: one test of each top-level build first, so that both builds
# start at once, then the unit tests while they compile, then the other
# top-level tests, longest first. A test that waits for its build holds a job.
# The occurrence unit's benches are the largest unit builds, so they go first.
COV_TOP_LEAD := test-top-index-regs test-top-single-full
COV_UNIT_TESTS := $(filter test-occ-%,$(UNIT_TESTS)) \
	$(filter-out test-model-% test-occ-%,$(UNIT_TESTS))
COV_TESTS ?= $(COV_TOP_LEAD) $(COV_UNIT_TESTS) $(filter-out $(COV_TOP_LEAD),$(COV_TOP_TESTS))

# Every test: the top-level tests are built in four hash groups per define set
COV_ALL_TESTS := $(filter-out test-model-%,$(TOP_TESTS) $(UNIT_TESTS))

ifdef KN_COVERAGE
# Inside the coverage make: the same rules, built by Verilator
export COV_COMPILE_JOBS COV_BUILD_SLOTS COV_RUN_CPU COV_RUN_TIMEOUT COV_TOP_KEEP
SIM_DEFINE = +define+$(1)
TEST_TIMEOUT := $(COV_TIMEOUT)
export KN_BUILD_ERROR_REGEX := ^coverage build failed
export KN_KNOWN_FAILURES := $(COV_DIR)/known_failures.txt
SIM_TEST = $(RUN_TEST) $(BUILD)/test/$(strip $(1)) $(strip $(1)) $(TEST_TIMEOUT) -- \
	env COV_TEST_NAME=$(strip $(1)) $(COV_DIR)/cov_test.sh $(BUILD) $(ROOT)/$(strip $(2)) $(strip $(3)) \
	"$(strip $(4))" $(strip $(5)) $(6)
endif

.PHONY: coverage coverage-all coverage-report

# Run the tests, then merge and judge: tests and whether to keep the listed top-level arms
define COV_RUN
	@$(COV_DIR)/check_tools.sh
	@rm -rf $(COV_BUILD)/build $(COV_BUILD)/test $(COV_BUILD)/report
	@start=$$(date +%s); \
	  $(MAKE) --no-print-directory -k -j$(COV_JOBS) KN_COVERAGE=1 BUILD=$(COV_BUILD) \
	    COV_TOP_KEEP="$(2)" $(1); \
	  echo "coverage: tests took $$(( $$(date +%s) - start )) s of wall time at -j$(COV_JOBS)"
	@$(ROOT)/scripts/test_summary.sh $(COV_BUILD)/test $(1) > $(COV_BUILD)/summary.txt; \
	  status=$$?; cat $(COV_BUILD)/summary.txt; \
	  python3 $(COV_DIR)/cov_report.py --root $(ROOT) --runs $(COV_BUILD)/test \
	    --out $(COV_BUILD)/report --exclusions $(COV_EXCLUSIONS) $(1) || status=1; \
	  [ $$status -eq 0 ] && echo "coverage: passed" || { echo "coverage: FAILED"; exit 1; }
endef

coverage:
	$(call COV_RUN,$(COV_TESTS),$(filter $(TOP_TESTS),$(COV_TESTS)))

coverage-all:
	$(call COV_RUN,$(COV_ALL_TESTS),)

# Report again from the runs already in build/coverage
coverage-report:
	@python3 $(COV_DIR)/cov_report.py --root $(ROOT) --runs $(COV_BUILD)/test \
	  --out $(COV_BUILD)/report --exclusions $(COV_EXCLUSIONS) $(COV_TESTS)
