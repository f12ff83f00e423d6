# Context and 12-mer unit tests
CTX_FILES := dv/units/ctx/ctx.f
CTX_MODEL := $(ROOT)/dv/units/ctx/ctx_model.c
CTX_FULL := $(call SIM_DEFINE,CTX_FULL_SIZE)
CTX_MID := $(call SIM_DEFINE,CTX_MID_SIZE)
CTX_MIX := +smem=40 +locate=30

UNIT_TESTS += test-ctx-count test-ctx-errors test-ctx-reset test-ctx-full test-ctx-full-reset \
	test-ctx-kmer-start test-ctx-smem test-ctx-smem-errors test-ctx-smem-full \
	test-ctx-smem-homopolymer test-ctx-abort test-ctx-mid

# Four contexts: full, parking on steps and summaries, lengths 1 to 320. The
# 12-mer unit takes a request every cycle, so a 12-mer request parks only when
# two meet in the issue stage's skid buffer, which a run need not reach.
test-ctx-count:
	@$(call SIM_TEST,test-ctx-count,$(CTX_FILES),tb_ctx,kn_ctx,1,$(CTX_MODEL) +seed=1 +reads=400 \
	  +expect_park=6 +expect_full=1 +bursts=1 +short=95)

# Errors on 12-mer lines and steps under heavy backpressure
test-ctx-errors:
	@$(call SIM_TEST,test-ctx-errors,$(CTX_FILES),tb_ctx,kn_ctx,2,$(CTX_MODEL) +seed=2 +reads=500 \
	  +step_error_rate=150 +line_error_rate=12 +step_ready=20 +mem_ready=30 +sum_ready=20 \
	  +expect_full=1 +bursts=1 +short=50)

# Reset in mid-traffic, then the rest of the batch from the first cycle after it
test-ctx-reset:
	@$(call SIM_TEST,test-ctx-reset,$(CTX_FILES),tb_ctx,kn_ctx,3,$(CTX_MODEL) +seed=3 +reads=300 \
	  +reset_at=3000 +step_error_rate=200 +line_error_rate=15 $(CTX_MIX))

# 512 contexts with long response delays, so that every context is busy
test-ctx-full:
	@$(call SIM_TEST,test-ctx-full,$(CTX_FILES),tb_ctx,kn_ctx,4,$(CTX_MODEL) $(CTX_FULL) +seed=4 \
	  +reads=3000 +start_gap=0 +max_delay=200 +step_error_rate=300 +line_error_rate=20 \
	  +expect_park=7 +expect_full=1 +bursts=1)

# The longest read here runs for about two million cycles on its own, so
# the watchdog is set well past that
test-ctx-full-reset:
	@$(call SIM_TEST,test-ctx-full-reset,$(CTX_FILES),tb_ctx,kn_ctx,5,$(CTX_MODEL) $(CTX_FULL) \
	  +seed=5 +reads=2000 +start_gap=0 +max_delay=200 +reset_at=20000 $(CTX_MIX) +watchdog=4000000)

# The 12-mer unit from a random start state
test-ctx-kmer-start:
	@$(call SIM_TEST,test-ctx-kmer-start,$(CTX_FILES),tb_ctx,kn_kmer,6,$(CTX_MODEL) +seed=6 \
	  +reads=300 +line_error_rate=10 +mem_ready=40 $(CTX_MIX))

# SMEM and locate reads with N runs, repeats and list overflow, records back-pressured
test-ctx-smem:
	@$(call SIM_TEST,test-ctx-smem,$(CTX_FILES),tb_ctx,kn_ctx,7,$(CTX_MODEL) +seed=7 +reads=400 \
	  $(CTX_MIX) +bursts=1 +rec_ready=40 +expect_park=14 +short=30)

test-ctx-smem-errors:
	@$(call SIM_TEST,test-ctx-smem-errors,$(CTX_FILES),tb_ctx,kn_ctx,8,$(CTX_MODEL) +seed=8 \
	  +reads=400 $(CTX_MIX) +step_error_rate=400 +line_error_rate=12 +bursts=1 +rec_ready=30)

test-ctx-smem-full:
	@$(call SIM_TEST,test-ctx-smem-full,$(CTX_FILES),tb_ctx,kn_ctx,9,$(CTX_MODEL) $(CTX_FULL) \
	  +seed=9 +reads=2000 $(CTX_MIX) +start_gap=0 +max_delay=200 +step_error_rate=2000 \
	  +line_error_rate=20 +expect_full=1 +watchdog=6000000)

# Reads of up to 320 A against a text with 300 A, so every listed interval
# survives the backward rounds up to 300 bases; the list overflows, with and
# without a 12-mer seed
test-ctx-smem-homopolymer:
	@$(call SIM_TEST,test-ctx-smem-homopolymer,$(CTX_FILES),tb_ctx,kn_ctx,10,$(CTX_MODEL) +seed=10 \
	  +reads=60 +homopolymer=24 +a_run=300 $(CTX_MIX) +rec_ready=40 +bursts=1 +watchdog=4000000)

# One of two busy rings dropped in mid-traffic, with faulted idle rings beside both
test-ctx-abort:
	@$(call SIM_TEST,test-ctx-abort,$(CTX_FILES),tb_ctx,kn_ctx,11,$(CTX_MODEL) $(CTX_FULL) +seed=11 \
	  +reads=1500 $(CTX_MIX) +start_gap=0 +max_delay=200 +step_error_rate=300 +line_error_rate=20 \
	  +abort_at=20000 +expect_full=1 +watchdog=4000000)

# Sixteen contexts with a 12-mer credit each, 12- to 14-base reads back to back
# and short response delays, so that more events arrive than the pipeline
# takes and starts and 12-mer returns queue up at the event pick
test-ctx-mid:
	@$(call SIM_TEST,test-ctx-mid,$(CTX_FILES),tb_ctx,kn_ctx,12,$(CTX_MODEL) $(CTX_MID) +seed=12 \
	  +reads=800 +start_gap=0 +max_delay=20 +short=100 +expect_full=1)

# Re-seeding. The text holds the staggered tiles and the core from 3,000
# bases on, and +plant gives the share of SMEM and locate reads cut from them.
CTX_RESEED_TEXT := +forward_len=3000 +plant=25
CTX_DEFAULTS := +reseed_len=28 +reseed_width=10 +minlen=19

UNIT_TESTS += test-ctx-reseed test-ctx-reseed-mix test-ctx-reseed-extremes test-ctx-reseed-store \
	test-ctx-reseed-homopolymer test-ctx-reseed-errors test-ctx-reseed-abort test-ctx-reseed-reset \
	test-ctx-reseed-reset-store test-ctx-reseed-abort-store test-ctx-reseed-full

# BWA-MEM's defaults on SMEM and locate reads, records back-pressured
test-ctx-reseed:
	@$(call SIM_TEST,test-ctx-reseed,$(CTX_FILES),tb_ctx,kn_ctx,13,$(CTX_MODEL) +seed=13 +reads=400 \
	  $(CTX_MIX) $(CTX_RESEED_TEXT) $(CTX_DEFAULTS) +bursts=1 +rec_ready=40 +watchdog=10000000 \
	  +expect_reseed=1)

# Fields drawn per read: off, the defaults, the extremes, a length below the
# minimum length, and random values; re-seeds that start from the table. A
# 12-mer start taken below the minimum size changes no record, only the
# steps, so this test also holds every read to the model's step count. That
# assumes the engine searches fragments shorter than the minimum length.
# Nothing is offered for 16 cycles after reset, and neither unit may be busy.
test-ctx-reseed-mix:
	@$(call SIM_TEST,test-ctx-reseed-mix,$(CTX_FILES),tb_ctx,kn_ctx,14,$(CTX_MODEL) +seed=14 +reads=600 \
	  $(CTX_MIX) $(CTX_RESEED_TEXT) +reseed_mix=1 +bursts=1 +watchdog=10000000 +exact_steps=1 \
	  +expect_reseed=129 +idle_after_reset=16)

# Length 1 and width 65,535, so every reported SMEM is re-seeded
test-ctx-reseed-extremes:
	@$(call SIM_TEST,test-ctx-reseed-extremes,$(CTX_FILES),tb_ctx,kn_ctx,15,$(CTX_MODEL) +seed=15 \
	  +reads=300 $(CTX_MIX) $(CTX_RESEED_TEXT) +reseed_len=1 +reseed_width=65535 +watchdog=10000000 \
	  +expect_reseed=3)

# Every SMEM read from the tiles, so one anchor has five or more qualifying SMEMs
test-ctx-reseed-store:
	@$(call SIM_TEST,test-ctx-reseed-store,$(CTX_FILES),tb_ctx,kn_ctx,16,$(CTX_MODEL) +seed=16 +reads=300 \
	  $(CTX_MIX) +forward_len=3000 +plant=100 $(CTX_DEFAULTS) +rec_ready=40 +expect_reseed=3)

# Runs of A at the extremes: a re-seed from the middle of a run fills the list
test-ctx-reseed-homopolymer:
	@$(call SIM_TEST,test-ctx-reseed-homopolymer,$(CTX_FILES),tb_ctx,kn_ctx,17,$(CTX_MODEL) +seed=17 \
	  +reads=60 +homopolymer=24 +a_run=300 $(CTX_MIX) +reseed_len=1 +reseed_width=65535 +rec_ready=40 \
	  +bursts=1 +watchdog=8000000 +expect_reseed=7)

test-ctx-reseed-errors:
	@$(call SIM_TEST,test-ctx-reseed-errors,$(CTX_FILES),tb_ctx,kn_ctx,18,$(CTX_MODEL) +seed=18 \
	  +reads=600 $(CTX_MIX) $(CTX_RESEED_TEXT) +reseed_mix=1 +step_error_rate=400 +line_error_rate=12 \
	  +bursts=1 +rec_ready=30 +watchdog=10000000 +expect_reseed=25)

test-ctx-reseed-abort:
	@$(call SIM_TEST,test-ctx-reseed-abort,$(CTX_FILES),tb_ctx,kn_ctx,19,$(CTX_MODEL) $(CTX_FULL) +seed=19 \
	  +reads=1500 $(CTX_MIX) +forward_len=3000 +plant=60 +reseed_mix=1 +start_gap=0 +max_delay=200 \
	  +step_error_rate=300 +line_error_rate=20 +abort_at=20000 +expect_full=1 +watchdog=12000000 \
	  +expect_reseed=33)

# Sixteen contexts, so that several reads are in flight at the reset
test-ctx-reseed-reset:
	@$(call SIM_TEST,test-ctx-reseed-reset,$(CTX_FILES),tb_ctx,kn_ctx,20,$(CTX_MODEL) $(CTX_MID) +seed=20 \
	  +reads=300 +reset_at=3000 +step_error_rate=200 +line_error_rate=15 $(CTX_MIX) +forward_len=3000 \
	  +plant=60 +reseed_mix=1 +expect_reseed=65)

# Every SMEM read from the tiles and a reset at cycle 5,000, which meets
# qualifying SMEMs that wait in the pending store
test-ctx-reseed-reset-store:
	@$(call SIM_TEST,test-ctx-reseed-reset-store,$(CTX_FILES),tb_ctx,kn_ctx,22,$(CTX_MODEL) $(CTX_MID) \
	  +seed=22 +reads=300 +reset_at=5000 $(CTX_MIX) +forward_len=3000 +plant=100 $(CTX_DEFAULTS) \
	  +expect_reseed=3)

# The same reads with one of two rings dropped at cycle 8,000 instead, which
# meets qualifying SMEMs waiting
test-ctx-reseed-abort-store:
	@$(call SIM_TEST,test-ctx-reseed-abort-store,$(CTX_FILES),tb_ctx,kn_ctx,23,$(CTX_MODEL) $(CTX_MID) \
	  +seed=23 +reads=300 +abort_at=8000 $(CTX_MIX) +forward_len=3000 +plant=100 $(CTX_DEFAULTS) \
	  +expect_reseed=3)

test-ctx-reseed-full:
	@$(call SIM_TEST,test-ctx-reseed-full,$(CTX_FILES),tb_ctx,kn_ctx,21,$(CTX_MODEL) $(CTX_FULL) \
	  +seed=21 +reads=3000 $(CTX_MIX) $(CTX_RESEED_TEXT) $(CTX_DEFAULTS) +start_gap=0 +max_delay=200 \
	  +step_error_rate=2000 +line_error_rate=20 +expect_full=1 +watchdog=12000000 +expect_reseed=3)

# Deliberate test bug on a copy: a re-seed search whose SMEM joined the empty
# pending store in the same event takes m = s. The records show it too, but
# the context checker must name the wrong minimum size itself.
UNIT_TESTS += test-ctx-reseed-same-event
test-ctx-reseed-same-event:
	@$(RUN_TEST) $(BUILD)/test/$@ $@ $(TEST_TIMEOUT) -- $(ROOT)/dv/tb/test_bug.sh \
	  $(ROOT)/dv/tests/cases/reseed_same_event_size.patch test-ctx-reseed \
	  'kn_ctx_chk: context [0-9]+ re-seed at [0-9]+ with minimum size [0-9]+, qualifying SMEM'

# Special texts and the widest fields
UNIT_TESTS += test-ctx-reseed-rare test-ctx-reseed-absent test-ctx-reseed-wide test-ctx-reseed-320

# A and T with one C in the middle, every read centred on it. A re-seed from
# the C starts on an interval of size 1, below its minimum size of 2, and
# must extend while the size holds.
test-ctx-reseed-rare:
	@$(call SIM_TEST,test-ctx-reseed-rare,$(CTX_FILES),tb_ctx,kn_ctx,13,$(CTX_MODEL) +seed=13 +reads=60 \
	  +smem=70 +locate=30 +forward_len=3000 +text=1 +read_kind=10 $(CTX_DEFAULTS) +expect_reseed=1 \
	  +expect_below=1 +watchdog=2000000)

# A and T only, with a C in the middle of every read: a first-round anchor on
# the C has size 0, below the first round's minimum of 1
test-ctx-reseed-absent:
	@$(call SIM_TEST,test-ctx-reseed-absent,$(CTX_FILES),tb_ctx,kn_ctx,22,$(CTX_MODEL) +seed=22 +reads=60 \
	  +smem=70 +locate=30 +forward_len=3000 +text=3 +read_kind=10 $(CTX_DEFAULTS) +expect_below=2 \
	  +watchdog=2000000)

# 65,564 A then 32,797 C. Reads of 30 A, 29 A and 30 C have SMEM sizes
# 65,535, 65,536 and 32,768, so at width 65,535 the first and last re-seed
# with minimum sizes 65,536 and 32,769, and the 29-base SMEM does not qualify.
# Half of the reads put a base before the run that ends its SMEM in a
# backward step, so the re-seed takes its minimum from the pending store.
test-ctx-reseed-wide:
	@$(call SIM_TEST,test-ctx-reseed-wide,$(CTX_FILES),tb_ctx,kn_ctx,23,$(CTX_MODEL) +seed=23 +reads=24 \
	  +smem=70 +locate=30 +forward_len=98361 +text=2 +text_run=32797 +read_kind=11 +minlen=19 \
	  +reseed_len=28 +reseed_width=65535 +expect_reseed=1 +expect_wide=1 +watchdog=2000000)

# Exact 320-base reads at re-seed length 320 and width 1. Each matches once,
# and those whose middle lies in the planted repeat give re-seed records.
test-ctx-reseed-320:
	@$(call SIM_TEST,test-ctx-reseed-320,$(CTX_FILES),tb_ctx,kn_ctx,24,$(CTX_MODEL) +seed=24 +reads=40 \
	  +smem=70 +locate=30 +forward_len=3000 +read_kind=13 +minlen=19 +reseed_len=320 +reseed_width=1 \
	  +expect_reseed=1 +watchdog=4000000)

# The result writer takes each summary up to 300 cycles late, as a cluster's
# summary can wait behind locate records, and no context may send anything
# before its summary is taken. Four contexts, so freed ones come back soon.
UNIT_TESTS += test-ctx-summary-taken test-ctx-early-free
test-ctx-summary-taken:
	@$(call SIM_TEST,test-ctx-summary-taken,$(CTX_FILES),tb_ctx,kn_ctx,25,$(CTX_MODEL) +seed=25 \
	  +reads=400 $(CTX_MIX) $(CTX_RESEED_TEXT) +reseed_mix=1 +rec_ready=40 +taken_delay=300 \
	  +expect_full=1 +watchdog=10000000)

# Deliberate test bug on a copy: the context is freed as its summary leaves it
test-ctx-early-free:
	@$(RUN_TEST) $(BUILD)/test/$@ $@ $(TEST_TIMEOUT) -- $(ROOT)/dv/tb/test_bug.sh \
	  $(ROOT)/dv/tests/cases/early_context_free.patch test-ctx-summary-taken \
	  'context [0-9]+ sent a (12-mer lookup|step|record) before the result writer took its summary'
