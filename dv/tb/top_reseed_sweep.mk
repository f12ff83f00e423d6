# Random re-seed sweep, outside CI

# Run n of each job takes the genome size (n - 1) mod 5 of the list, repeats planted over 40%
# of an even run's genome, the sizes small, 64 contexts or full by (n - 1) mod 3, and the
# counter checks when n mod 4 is 1. Every batch draws its own minimum length, re-seed length
# and width.
SWEEP_SEEDS ?= 16
SWEEP_BASE ?= 7000
SWEEP_JOBS ?= 2
SWEEP_GENOMES := 20000 40000 100000 200000 400000
SWEEP_WIDE := $(TOP_SMALL) $(call SIM_DEFINE,TB_CONTEXTS=64) $(call SIM_DEFINE,TB_WALKS=64)
SWEEP_NUMBERS = $(shell seq 1 $(SWEEP_SEEDS))
SWEEP_RUNS = $(foreach n,$(SWEEP_NUMBERS),sweep-reseed-smem-$(n) sweep-reseed-locate-$(n))

.PHONY: probe-reseed-sweep

probe-reseed-sweep:
	@rm -f $(addprefix $(BUILD)/test/,$(addsuffix /result,$(SWEEP_RUNS)))
	@-$(MAKE) --no-print-directory $(REFMODEL_LIB)
	@-$(MAKE) --no-print-directory -k -j$(SWEEP_JOBS) $(SWEEP_RUNS)
	@$(ROOT)/scripts/test_summary.sh $(BUILD)/test $(SWEEP_RUNS)

sweep-reseed-%: $(REFMODEL_LIB)
	@set -- $(subst -, ,$@); job=$$3; n=$$4; \
	seed=$$(( $(SWEEP_BASE) + 2 * n )); [ $$job = locate ] && seed=$$(( seed + 1 )); \
	genome=$$(echo $(SWEEP_GENOMES) | cut -d ' ' -f $$(( (n - 1) % 5 + 1 ))); \
	repeats=$$(( n % 2 == 0 ? 40 : 0 )); \
	case $$(( (n - 1) % 3 )) in 0) size="$(TOP_SMALL)" ;; 1) size="$(SWEEP_WIDE)" ;; *) size="" ;; esac; \
	counters=; [ $$(( n % 4 )) -eq 1 ] && counters=+counters; \
	$(call TOP_TEST,$@,$$seed,reseed_sweep,$$size +sweep_job=$$job +genome=$$genome \
	  +repeats=$$repeats $$counters +max_cycles=40000000)

# Sweep runs that failed, at their own seeds and settings. Their batches come from the
# testbench's random draws, so a run is repeated up to its failing batch, which keeps every
# draw before it.
TOP_TESTS += test-top-reseed-sweep-summary test-top-reseed-sweep-summary-off

# The first two batches of sweep-reseed-locate-1
test-top-reseed-sweep-summary:
	@$(call TOP_TEST,test-top-reseed-sweep-summary,7003,reseed_sweep,$(TOP_SMALL) +sweep_job=locate \
	  +genome=20000 +repeats=0 +counters +length_batches=2 +random_batches=0 \
	  +max_cycles=40000000)

# The same two batches with re-seeding off
test-top-reseed-sweep-summary-off:
	@$(call TOP_TEST,test-top-reseed-sweep-summary-off,7003,reseed_sweep,$(TOP_SMALL) \
	  +sweep_job=locate +genome=20000 +repeats=0 +counters +length_batches=2 +random_batches=0 \
	  +reseed_len=0 +reseed_width=0 +max_cycles=40000000)

# Deliberate test bug on a copy: contexts freed as their summaries leave them,
# as before the fix, must trip the top-level checker with re-seeding on
TOP_TESTS += test-top-early-free
test-top-early-free:
	@$(RUN_TEST) $(BUILD)/test/$@ $@ $(TEST_TIMEOUT) -- $(ROOT)/dv/tb/test_bug.sh \
	  $(ROOT)/dv/tests/cases/early_context_free.patch test-top-reseed-sweep-summary \
	  'kn_top_chk: cluster [0-9]+ record of context [0-9]+ sent while its last summary'
