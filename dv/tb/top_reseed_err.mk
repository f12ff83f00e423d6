# Re-seeding under injected DRAM errors

# The 400 kb genome leaves lines that re-seed searches read and no first round does
TOP_TESTS += test-top-reseed-err test-top-locate-reseed-err

test-top-reseed-err:
	@$(call TOP_TEST,test-top-reseed-err,141,reseed_err,$(TOP_SMALL) +genome=400000)

test-top-locate-reseed-err:
	@$(call TOP_TEST,test-top-locate-reseed-err,142,locate_random,$(TOP_SMALL) +rounds=2 \
	  +cap_max=60 +errors $(RESEED_DEFAULTS))
