# Probe runs: the performance mixes with the path probes bound in, outside CI

PROBE := $(call SIM_DEFINE,KN_PROBE)

.PHONY: probe-locate probe-smem

# Each run takes as long as its performance test
probe-locate probe-smem: TEST_TIMEOUT = 2400

# The locate window of test-top-perf-locate opens about 120,000 cycles after reset
probe-locate:
	@-$(call TOP_TEST,probe-locate,54,perf_locate,$(PERF_GENOME) +warmup=100000 +window=50000 \
	  $(PROBE) +probe_from=120000 +probe_to=170000)
	@grep -E '^(perf|probe-locate):' $(BUILD)/test/probe-locate/log

probe-smem:
	@-$(call TOP_TEST,probe-smem,53,perf_smem,$(PERF_GENOME) $(PROBE))
	@grep -E '^(perf|probe):' $(BUILD)/test/probe-smem/log
