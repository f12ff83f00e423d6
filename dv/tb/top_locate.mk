# Locate tests

TOP_TESTS += test-top-locate test-top-locate-cap test-top-locate-overflow \
	test-top-locate-err-sample test-top-locate-sentinel test-top-locate-shift0 \
	test-top-locate-shift7 test-top-locate-palindrome test-top-locate-boundary \
	test-top-locate-contigs test-top-locate-sample-edge test-top-locate-sample-edge-high \
	test-top-locate-contig-reload \
	test-top-locate-caps test-top-locate-abort test-top-locate-abort-full \
	test-top-locate-dram-error test-top-locate-dram-error-full test-top-locate-reset \
	test-top-locate-random-s1 test-top-locate-random-s2 test-top-locate-random-full \
	test-top-locate-one-port test-top-locate-meet test-top-locate-meet-full \
	test-top-locate-walks-full test-top-locate-rready

test-top-locate:
	@$(call TOP_TEST,test-top-locate,45,locate,$(TOP_SMALL))

test-top-locate-cap:
	@$(call TOP_TEST,test-top-locate-cap,46,locate_cap,$(TOP_SMALL))

test-top-locate-overflow:
	@$(call TOP_TEST,test-top-locate-overflow,47,locate_overflow,$(TOP_SMALL))

test-top-locate-err-sample:
	@$(call TOP_TEST,test-top-locate-err-sample,48,locate_err_sample,$(TOP_SMALL))

# Directed corners
test-top-locate-sentinel:
	@$(call TOP_TEST,test-top-locate-sentinel,71,locate_sentinel,$(TOP_SMALL))

test-top-locate-shift0:
	@$(call TOP_TEST,test-top-locate-shift0,72,locate_shift,$(TOP_SMALL) +sample_shift=0)

test-top-locate-shift7:
	@$(call TOP_TEST,test-top-locate-shift7,73,locate_shift,$(TOP_SMALL) +sample_shift=7)

test-top-locate-palindrome:
	@$(call TOP_TEST,test-top-locate-palindrome,74,locate_palindrome,$(TOP_SMALL))

test-top-locate-boundary:
	@$(call TOP_TEST,test-top-locate-boundary,75,locate_boundary,$(TOP_SMALL))

test-top-locate-contigs:
	@$(call TOP_TEST,test-top-locate-contigs,76,locate_contigs,$(TOP_SMALL) +sample_shift=3)

test-top-locate-sample-edge:
	@$(call TOP_TEST,test-top-locate-sample-edge,77,locate_sample_edge,$(TOP_SMALL) +sample_shift=3)

test-top-locate-sample-edge-high:
	@$(call TOP_TEST,test-top-locate-sample-edge-high,80,locate_sample_edge,$(TOP_SMALL) \
	  +sample_shift=3 +index_options=2)

test-top-locate-contig-reload:
	@$(call TOP_TEST,test-top-locate-contig-reload,78,locate_contig_reload,$(TOP_SMALL))

test-top-locate-caps:
	@$(call TOP_TEST,test-top-locate-caps,79,locate_caps,$(TOP_SMALL) +sample_shift=1)

# Abort, DRAM errors and reset under locate traffic
test-top-locate-abort:
	@$(call TOP_TEST,test-top-locate-abort,81,locate_abort,$(TOP_SMALL))

test-top-locate-abort-full:
	@$(call TOP_TEST,test-top-locate-abort-full,87,locate_abort)

test-top-locate-dram-error:
	@$(call TOP_TEST,test-top-locate-dram-error,82,locate_dram_error,$(TOP_SMALL))

test-top-locate-dram-error-full:
	@$(call TOP_TEST,test-top-locate-dram-error-full,88,locate_dram_error,+load_batches=4)

test-top-locate-reset:
	@$(call TOP_TEST,test-top-locate-reset,83,locate_reset,$(TOP_SMALL))

# Random locate runs
test-top-locate-random-s1:
	@$(call TOP_TEST,test-top-locate-random-s1,84,locate_random,$(TOP_SMALL) +rounds=2 +cap_max=60 \
	  +errors)

test-top-locate-random-s2:
	@$(call TOP_TEST,test-top-locate-random-s2,85,locate_random,$(TOP_SMALL) +rounds=2 +cap_max=60 \
	  +genome=50000)

test-top-locate-random-full:
	@$(call TOP_TEST,test-top-locate-random-full,86,locate_random,+rounds=1 +errors)

# Random locate runs with re-seeding on, without DRAM errors
TOP_TESTS += test-top-locate-reseed test-top-locate-reseed-extreme

test-top-locate-reseed:
	@$(call TOP_TEST,test-top-locate-reseed,134,locate_random,$(TOP_SMALL) +rounds=2 \
	  +cap_max=60 $(RESEED_DEFAULTS))

test-top-locate-reseed-extreme:
	@$(call TOP_TEST,test-top-locate-reseed-extreme,135,locate_random,$(TOP_SMALL) +rounds=2 \
	  +cap_max=60 $(RESEED_EXTREMES))

# Locate path under load: walks on one port, walks meeting on a line, full walk slots and
# DRAM returns in bursts. Walk slots are at most the contexts, so both grow together.
LOCATE_WIDE := $(TOP_SMALL) $(call SIM_DEFINE,TB_CONTEXTS=64) $(call SIM_DEFINE,TB_WALKS=64)

# 128 walk slots and a cache of 64 lines, so that walks miss on lines they read before
test-top-locate-one-port:
	@$(call TOP_TEST,test-top-locate-one-port,91,locate_one_port,$(TOP_SMALL) \
	  $(call SIM_DEFINE,TB_CONTEXTS=128) $(call SIM_DEFINE,TB_WALKS=128) \
	  $(call SIM_DEFINE,TB_LINES=64))

test-top-locate-meet:
	@$(call TOP_TEST,test-top-locate-meet,92,locate_meet,$(TOP_SMALL))

test-top-locate-meet-full:
	@$(call TOP_TEST,test-top-locate-meet-full,93,locate_meet)

test-top-locate-walks-full:
	@$(call TOP_TEST,test-top-locate-walks-full,94,locate_walks_full,$(TOP_SMALL))

test-top-locate-rready:
	@$(call TOP_TEST,test-top-locate-rready,95,locate_rready,$(LOCATE_WIDE))

# The first half of test-top-locate-rready, for make coverage only, as make test runs the whole
test-top-locate-rready-one:
	@$(call TOP_TEST,test-top-locate-rready-one,96,locate_rready_one,$(LOCATE_WIDE))

# One port's ARREADY held low for 5,000 cycles in the middle of a locate-heavy and an SMEM
# mix. A 400 kb genome keeps the bucket reads missing in the cache, and at the small sizes
# 64 contexts and walk slots a cluster keep every port's IDs in use before the hold.
PORT_HOLD := +genome=400000 +hold_cycles=5000
PORT_HOLD_SMALL := $(LOCATE_WIDE) $(PORT_HOLD) +hold_batches=2 +hold_reads=24

TOP_TESTS += test-top-port-hold-locate test-top-port-hold-smem test-top-port-hold-locate-full \
	test-top-port-hold-smem-full

test-top-port-hold-locate:
	@$(call TOP_TEST,test-top-port-hold-locate,111,port_hold,$(PORT_HOLD_SMALL) \
	  +hold_mix=locate +hold_port=0)

test-top-port-hold-smem:
	@$(call TOP_TEST,test-top-port-hold-smem,112,port_hold,$(PORT_HOLD_SMALL) \
	  +hold_mix=smem +hold_port=2)

# Full size on a loaded machine can pass the default wall-clock limit
test-top-port-hold-locate-full test-top-port-hold-smem-full: TEST_TIMEOUT = 1800

test-top-port-hold-locate-full:
	@$(call TOP_TEST,test-top-port-hold-locate-full,113,port_hold,$(PORT_HOLD) +hold_mix=locate \
	  +hold_port=1 +hold_rings=16 +hold_reads=8 +warm_reads=20000)

test-top-port-hold-smem-full:
	@$(call TOP_TEST,test-top-port-hold-smem-full,114,port_hold,$(PORT_HOLD) +hold_mix=smem \
	  +hold_port=3 +hold_rings=16 +hold_reads=16 +warm_reads=20000)

# Two holds in turn on an SMEM and locate mix: the second port is held 1,000 cycles after the
# first one's release, while its backlog still drains, and each released port must take reads
# again. At full size the locate batches are half the size of the SMEM ones.
PORT_HOLD_RELEASE := +hold_mix=mixed +hold2_cycles=3000 +hold_gap=1000

TOP_TESTS += test-top-port-hold-release test-top-port-hold-release-full
TESTS_FIRST += test-top-port-hold-release-full

test-top-port-hold-release:
	@$(call TOP_TEST,test-top-port-hold-release,123,port_hold_release,$(PORT_HOLD_SMALL) \
	  $(PORT_HOLD_RELEASE) +hold_port=2 +hold_port2=0)

test-top-port-hold-release-full: TEST_TIMEOUT = 1800

test-top-port-hold-release-full:
	@$(call TOP_TEST,test-top-port-hold-release-full,124,port_hold_release,$(PORT_HOLD) \
	  $(PORT_HOLD_RELEASE) +hold_port=0 +hold_port2=3 +hold_rings=16 +hold_reads=16 \
	  +hold_locate_reads=8 +warm_reads=20000)

# Abort and SLVERR with reads in flight on every port, reset with a port held, and a write
# error among the positions of a large cap
TOP_TESTS += test-top-locate-abort-inflight test-top-locate-slverr-ports \
	test-top-locate-reset-hold test-top-ret-drop

test-top-locate-abort-inflight:
	@$(call TOP_TEST,test-top-locate-abort-inflight,115,locate_abort_inflight,$(LOCATE_WIDE))

test-top-locate-slverr-ports:
	@$(call TOP_TEST,test-top-locate-slverr-ports,116,locate_slverr_ports,$(TOP_SMALL))

test-top-locate-reset-hold:
	@$(call TOP_TEST,test-top-locate-reset-hold,117,reset_load,$(TOP_SMALL) +hold_port=2)

test-top-ret-drop:
	@$(call TOP_TEST,test-top-ret-drop,118,ret_drop,$(LOCATE_WIDE) +sample_shift=3)
