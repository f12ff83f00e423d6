# Walk engine unit tests
WALK_FILES := dv/units/walk/walk.f
WALK_MODEL := $(addprefix $(ROOT)/dv/model/,kn_genome.c kn_sais.c kn_index.c kn_search.c kn_dpi.c)
WALK_SMALL := $(call SIM_DEFINE,WALK_WALKS=4)

UNIT_TESTS += test-walk-basic test-walk-errors test-walk-small test-walk-full test-walk-drop \
	test-walk-reset test-walk-samples test-walk-corrupt test-walk-limit test-walk-lf-rate \
	test-walk-held-port test-walk-second-half

# Every sample shift, quotient edges, rows around PRIMARY and straddling samples
test-walk-basic:
	@$(call SIM_TEST,test-walk-basic,$(WALK_FILES),tb_walk,kn_loc_walk,1,$(WALK_MODEL) +seed=1)

# SLVERR and format errors on LF steps, SLVERR on sample lines, samples across
# a 4 KB page, and a ring dropped in mid-walk
test-walk-errors:
	@$(call SIM_TEST,test-walk-errors,$(WALK_FILES),tb_walk,kn_loc_walk,2,$(WALK_MODEL) +seed=2 \
	  +options=2 +lf_error=20 +sample_error=60 +drop_shift=3 +drop_after=2000 +random_samples)

# Four slots, long answer delays and heavy back-pressure on every stream
test-walk-small:
	@$(call SIM_TEST,test-walk-small,$(WALK_FILES),tb_walk,kn_loc_walk,3,$(WALK_MODEL) $(WALK_SMALL) \
	  +seed=3 +positions=3000 +max_delay=200 +lf_ready=40 +mem_ready=30 +walk_ready=20 \
	  +lf_error=10 +sample_error=30 +drop_shift=2 +drop_after=500 +watchdog=100000 +random_samples)

# Every slot in use with DRAM-like delays; LF steps must issue at one a cycle
test-walk-full:
	@$(call SIM_TEST,test-walk-full,$(WALK_FILES),tb_walk,kn_loc_walk,4,$(WALK_MODEL) +seed=4 \
	  +shifts=30 +positions=60000 +max_delay=400 +lf_ready=100 +mem_ready=100 +walk_ready=100 \
	  +item_gap=0 +min_lf_rate=990)

# A ring dropped while every slot is busy, with errors
test-walk-drop:
	@$(call SIM_TEST,test-walk-drop,$(WALK_FILES),tb_walk,kn_loc_walk,5,$(WALK_MODEL) +seed=5 \
	  +shifts=20 +positions=40000 +max_delay=300 +lf_error=5 +sample_error=20 +drop_shift=5 \
	  +drop_after=6000)

# Reset in mid-walk with every slot busy, then the rest of the items from the
# first cycle after it
test-walk-reset:
	@$(call SIM_TEST,test-walk-reset,$(WALK_FILES),tb_walk,kn_loc_walk,6,$(WALK_MODEL) +seed=6 \
	  +shifts=28 +positions=20000 +max_delay=300 +sample_error=20 +reset_at=3000)

# Random 40-bit sample entries, so every byte of a straddling entry counts
test-walk-samples:
	@$(call SIM_TEST,test-walk-samples,$(WALK_FILES),tb_walk,kn_loc_walk,7,$(WALK_MODEL) +seed=7 \
	  +shifts=0F +positions=8000 +random_samples)

# A corrupt index whose LF maps some unsampled rows to themselves: walks that
# reach one end with FORMAT_ERROR after TEXT_LEN steps
test-walk-corrupt:
	@$(call SIM_TEST,test-walk-corrupt,$(WALK_FILES),tb_walk,kn_loc_walk,8,$(WALK_MODEL) +seed=8 \
	  +genome=1000 +shifts=FE +corrupt_lf=3 +positions=4000 +max_delay=8 +watchdog=200000)

# TEXT_LEN set below the walk lengths: walks of exactly TEXT_LEN steps end
# normally and longer ones with FORMAT_ERROR
test-walk-limit:
	@$(call SIM_TEST,test-walk-limit,$(WALK_FILES),tb_walk,kn_loc_walk,9,$(WALK_MODEL) +seed=9 \
	  +shifts=38 +step_limit=12 +positions=8000 +lf_error=5)

# Both LF lanes always ready and short answer delays, at s = 5: the two banks
# issue two LF steps a cycle while both hold steps, and at least 1.4 a cycle
# over every busy cycle
test-walk-lf-rate:
	@$(call SIM_TEST,test-walk-lf-rate,$(WALK_FILES),tb_walk,kn_loc_walk,10,$(WALK_MODEL) +seed=10 \
	  +shifts=20 +positions=80000 +max_delay=24 +lf_ready=100 +mem_ready=100 +walk_ready=100 \
	  +item_gap=0 +min_both_rate=1990 +min_busy_rate=1400)

# Port 1 takes no sample read for 6,000 cycles of every phase while the other
# ports are always ready: their reads keep leaving, each within 50 cycles of
# its request
test-walk-held-port:
	@$(call SIM_TEST,test-walk-held-port,$(WALK_FILES),tb_walk,kn_loc_walk,11,$(WALK_MODEL) +seed=11 \
	  +shifts=06 +positions=30000 +max_delay=100 +mem_ready=100 +hold_port=1 +hold_from=1000 \
	  +hold_cycles=6000 +read_bound=50 +min_free_reads=500 +watchdog=20000)

# Random sample entries, and the line of half 0 of a straddling entry held
# back until half 1 has come back
test-walk-second-half:
	@$(call SIM_TEST,test-walk-second-half,$(WALK_FILES),tb_walk,kn_loc_walk,12,$(WALK_MODEL) +seed=12 \
	  +shifts=0F +positions=8000 +random_samples +second_first)
