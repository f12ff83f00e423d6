# Counter tests and performance runs

TOP_TESTS += test-top-counters test-top-counters-full

test-top-counters:
	@$(call TOP_TEST,test-top-counters,55,counters,$(TOP_SMALL))

test-top-counters-full:
	@$(call TOP_TEST,test-top-counters-full,56,counters)

# Long runs join make test with TOP_LONG=1, or run alone with make test-top-long
TOP_TESTS_LONG := test-top-perf-count test-top-perf-smem test-top-perf-smem-200k \
	test-top-perf-locate test-top-perf-smem-ar10 test-top-perf-locate-ar10 \
	test-top-perf-smem-reseed

ifeq ($(TOP_LONG),1)
TOP_TESTS += $(TOP_TESTS_LONG)
endif

# The requirement's targets, which make targets and CI check. Each is its
# performance run with the same seed and plusargs, stopped once the window
# closes, so it measures the same cycles of the same simulation as the whole
# run and gives the same figures. The whole run also checks every result.
TARGET_TESTS := test-top-target-smem test-top-target-locate test-top-target-smem-reseed

.PHONY: test-top-long $(TOP_TESTS_LONG) $(TARGET_TESTS)

$(TARGET_TESTS): TEST_TIMEOUT = 1800

test-top-target-smem:
	@$(call TOP_TEST,test-top-target-smem,53,perf_smem,$(PERF_GENOME) +window_only)

test-top-target-locate:
	@$(call TOP_TEST,test-top-target-locate,54,perf_locate,$(PERF_GENOME) +warmup=100000 \
	  +window=50000 +window_only)

# The SMEM targets with re-seeding on at BWA-MEM's defaults, on the same reads and window
test-top-target-smem-reseed:
	@$(call TOP_TEST,test-top-target-smem-reseed,53,perf_smem,$(PERF_GENOME) \
	  +reseed_len=28 +reseed_width=10 +window_only)

# A run on a 4 Mb genome takes 17 to 24 CPU-minutes, most of it after the window while
# every batch completes, so the limit holds on one core of its own but not on a loaded machine
$(TOP_TESTS_LONG): TEST_TIMEOUT = 2400

test-top-long:
	@rm -rf $(addprefix $(BUILD)/test/,$(addsuffix /result,$(TOP_TESTS_LONG)))
	@-$(MAKE) --no-print-directory -k $(TOP_TESTS_LONG)
	@$(ROOT)/scripts/test_summary.sh $(BUILD)/test $(TOP_TESTS_LONG)

# Performance runs at full size with a fixed 300-cycle DRAM latency
PERF_GENOME := +genome=4000000 +max_cycles=20000000

test-top-perf-count:
	@$(call TOP_TEST,test-top-perf-count,52,perf_count,$(PERF_GENOME))

test-top-perf-smem:
	@$(call TOP_TEST,test-top-perf-smem,53,perf_smem,$(PERF_GENOME))

test-top-perf-smem-200k:
	@$(call TOP_TEST,test-top-perf-smem-200k,57,perf_smem,+genome=200000 +max_cycles=20000000)

test-top-perf-locate:
	@$(call TOP_TEST,test-top-perf-locate,54,perf_locate,$(PERF_GENOME) +warmup=100000 +window=50000)

test-top-perf-smem-reseed:
	@$(call TOP_TEST,test-top-perf-smem-reseed,53,perf_smem,$(PERF_GENOME) +reseed_len=28 \
	  +reseed_width=10)

# The same mixes with port 0's ARREADY low on 10% of cycles. The requirement's DRAM model has
# no AR backpressure, so these are measurements and check no target.
test-top-perf-smem-ar10:
	@$(call TOP_TEST,test-top-perf-smem-ar10,53,perf_smem,$(PERF_GENOME) +ar_hold_port=0 \
	  +ar_hold_pct=10)

test-top-perf-locate-ar10:
	@$(call TOP_TEST,test-top-perf-locate-ar10,54,perf_locate,$(PERF_GENOME) +warmup=100000 \
	  +window=50000 +ar_hold_port=0 +ar_hold_pct=10)

# Every top-level run and probe loads the model library
ifndef KN_COVERAGE
$(filter-out test-model-%,$(TOP_TESTS)) $(TOP_TESTS_LONG) $(TARGET_TESTS) probe-locate probe-smem: \
  $(REFMODEL_LIB)
endif
