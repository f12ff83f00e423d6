# Line, branch and cover-point coverage under Verilator
#
# make coverage runs the tests of COV_UNIT_TESTS and COV_TOP_TESTS through the
# same test rules as make test, in a second make whose SIM_TEST builds the
# bench under Verilator and runs it in build/coverage/test/<name>/. The runs
# are merged and judged by cov_report.py, and cov_run.sh prints the verdict
# with the run's wall and CPU time. make coverage-all runs every test instead.

COV_DIR := $(ROOT)/dv/coverage
COV_BUILD := $(BUILD)/coverage
COV_JOBS ?= 8
COV_COMPILE_JOBS ?= 3
COV_BUILD_SLOTS ?= 3
# A run's limit is in CPU seconds, because a wall-clock limit fails tests on a
# loaded machine. The wall-clock limits only catch a run that stops using CPU,
# and a test's own limit includes the wait for the build it shares.
COV_RUN_CPU ?= 900
COV_RUN_TIMEOUT ?= 7200
COV_TIMEOUT ?= 10800
COV_EXCLUSIONS := $(COV_DIR)/exclusions.tsv
COV_FIFO_MISSES := $(COV_DIR)/fifo_misses.tsv

# Top-level tests of make coverage. All but the last take TB_SMALL, so they
# share one build. test-top-locate-rready-one, with 64 walk slots a cluster,
# is the only one that drops DRAM RREADY and is not part of make test. The
# three re-seed tests hit the re-seed cover points: a full pending store, a
# re-seed record on a locate job, and an abort after a qualifying record.
COV_TOP_TESTS := \
	test-top-cover-stall \
	test-top-cover-epochs \
	test-top-reset \
	test-top-locate-cap \
	test-top-locate-palindrome \
	test-top-smem \
	test-top-reseed-overflow \
	test-top-reseed-result-overflow \
	test-top-reseed-abort \
	test-top-locate-rready-one

# Unit tests of make coverage: one build of each bench, and of its tests those
# that reach a line, branch, cover point or FIFO fill that no other listed test
# reaches. The occurrence bench goes first, as its build is the largest. The
# four re-seed tests of the context bench end reads by DRAM errors, by reset
# and by a drop during a re-seed, the context checker's cover points, in
# builds that the list already holds.
COV_UNIT_TESTS := \
	test-occ-4-seed \
	test-ctx-count test-ctx-errors test-ctx-reset test-ctx-kmer-start test-ctx-mid \
	test-ctx-reseed-errors test-ctx-reseed-reset test-ctx-reseed-reset-store \
	test-ctx-reseed-abort-store \
	test-walk-drop test-walk-limit test-walk-samples test-walk-small \
	test-ocache-xstart \
	test-hostret-ret test-hostret-ret-abort-many test-hostret-regs-strobes \
	test-dmardec-directed test-dmardec-random-s3 test-dmardec-fault-events \
	test-mport-random test-mport-exhaust \
	test-contig-random \
	test-creq-random \
	test-lib-ram-macros

# Run order: the first top-level test starts the top-level build at once, and
# the RREADY test its own, the unit tests run while they compile, then the
# other top-level tests
COV_TESTS ?= $(firstword $(COV_TOP_TESTS)) $(lastword $(COV_TOP_TESTS)) $(COV_UNIT_TESTS) \
	$(filter-out $(firstword $(COV_TOP_TESTS)) $(lastword $(COV_TOP_TESTS)),$(COV_TOP_TESTS))

# Every test: the top-level tests are built in four hash groups per define set
COV_ALL_TESTS := $(filter-out test-model-%,$(TOP_TESTS) $(UNIT_TESTS))

# The inner make is started without the outer one's flags, so the settings go
# by the environment
export COV_COMPILE_JOBS COV_BUILD_SLOTS COV_RUN_CPU COV_RUN_TIMEOUT COV_TIMEOUT

ifdef KN_COVERAGE
# Inside the coverage make: the same rules, built by Verilator
export COV_TOP_KEEP
SIM_DEFINE = +define+$(1)
TEST_TIMEOUT := $(COV_TIMEOUT)
export KN_BUILD_ERROR_REGEX := ^coverage build failed
export KN_KNOWN_FAILURES := $(COV_DIR)/known_failures.txt
SIM_TEST = $(RUN_TEST) $(BUILD)/test/$(strip $(1)) $(strip $(1)) $(TEST_TIMEOUT) -- \
	env COV_TEST_NAME=$(strip $(1)) $(COV_DIR)/cov_test.sh $(BUILD) $(ROOT)/$(strip $(2)) $(strip $(3)) \
	"$(strip $(4))" $(strip $(5)) $(6)
endif

.PHONY: coverage coverage-all coverage-report

coverage:
	@$(COV_DIR)/cov_run.sh $(ROOT) $(COV_BUILD) $(COV_JOBS) "$(filter $(TOP_TESTS) $(COV_TOP_TESTS),$(COV_TESTS))" $(COV_TESTS)

coverage-all:
	@$(COV_DIR)/cov_run.sh $(ROOT) $(COV_BUILD) $(COV_JOBS) "" $(COV_ALL_TESTS)

# Report again from the runs already in build/coverage
coverage-report:
	@python3 $(COV_DIR)/cov_report.py --root $(ROOT) --runs $(COV_BUILD)/test \
	  --out $(COV_BUILD)/report --exclusions $(COV_EXCLUSIONS) --fifo-misses $(COV_FIFO_MISSES) \
	  $(COV_TESTS)
