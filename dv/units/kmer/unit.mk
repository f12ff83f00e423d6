# 12-mer unit tests
KMER_FILES := dv/units/kmer/kmer.f
KMER_SMALL := $(call SIM_DEFINE,KMER_CONTEXTS=8)

UNIT_TESTS += test-kmer-random test-kmer-small test-kmer-held-port test-kmer-credits test-kmer-reset

# Random lookups of 512 contexts with SLVERR and reserved-byte returns
test-kmer-random:
	@$(call SIM_TEST,test-kmer-random,$(KMER_FILES),tb_kmer,kn_kmer,1,+seed=1 +lookups=30000 \
	  +max_delay=200 +slverr=30 +reserved=30)

# Eight contexts under heavy back-pressure on every stream
test-kmer-small:
	@$(call SIM_TEST,test-kmer-small,$(KMER_FILES),tb_kmer,kn_kmer,2,$(KMER_SMALL) +seed=2 \
	  +lookups=5000 +mem_ready=20 +ret_ready=20 +max_delay=60 +slverr=50 +reserved=50)

# Port 2 takes nothing for 8,000 cycles and port 0 answers 3,000 cycles late
# for part of that time, so it runs out of credits. Reads for ports 1 and 3,
# always ready, leave within 50 cycles of their request throughout.
test-kmer-held-port:
	@$(call SIM_TEST,test-kmer-held-port,$(KMER_FILES),tb_kmer,kn_kmer,3,+seed=3 +lookups=40000 \
	  +req_rate=25 +mem_ready=100 +ret_ready=90 +max_delay=20 +slverr=10 +reserved=10 +hold_port=2 \
	  +hold_from=2000 +hold_cycles=8000 +stuck_contexts=64 +slow_port=0 +slow_from=4000 \
	  +slow_cycles=2000 +slow_delay=3000 +read_bound=50 +min_free_reads=1000 +watchdog=10000)

# The contexts take no interval for 3,000 cycles, so every port uses all its
# credits and the return queue fills, and no line return waits
test-kmer-credits:
	@$(call SIM_TEST,test-kmer-credits,$(KMER_FILES),tb_kmer,kn_kmer,4,+seed=4 +lookups=20000 \
	  +max_delay=300 +ret_pause_from=3000 +ret_pause_cycles=3000 +watchdog=10000)

# Reset in mid-traffic three times, and a request in the first cycle after
# every reset
test-kmer-reset:
	@$(call SIM_TEST,test-kmer-reset,$(KMER_FILES),tb_kmer,kn_kmer,5,+seed=5 +lookups=20000 \
	  +max_delay=100 +slverr=20 +reserved=20 +reset_at=3000 +resets=3)
