# Re-seeding under injected DRAM errors

# The 400 kb genome leaves lines that re-seed searches read and no first round does
TOP_TESTS += test-top-reseed-err test-top-locate-reseed-err

test-top-reseed-err:
	@$(call TOP_TEST,test-top-reseed-err,141,reseed_err,$(TOP_SMALL) +genome=400000)

test-top-locate-reseed-err:
	@$(call TOP_TEST,test-top-locate-reseed-err,142,locate_random,$(TOP_SMALL) +rounds=2 \
	  +cap_max=60 +errors $(RESEED_DEFAULTS))

# Deliberate test bug on a copy: the DRAM model answers the lines that only re-seed
# searches read without SLVERR, as an engine that drops a re-seed step's read error
# would see them. The reads whose first round reads no failing line must then fail.
TOP_TESTS += test-top-reseed-err-dropped
test-top-reseed-err-dropped:
	@$(RUN_TEST) $(BUILD)/test/$@ $@ $(TEST_TIMEOUT) -- $(ROOT)/dv/tb/test_bug.sh \
	  $(ROOT)/dv/tests/cases/reseed_err_dropped.patch test-top-reseed-err \
	  'expected status 3 and no interval' 'testbench search'
