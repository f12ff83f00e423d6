# Bucket cache unit tests
OCACHE_FILES := dv/units/ocache/ocache.f
OCACHE_MID := $(call SIM_DEFINE,OCACHE_MID)
OCACHE_FULL := $(call SIM_DEFINE,OCACHE_FULL)

UNIT_TESTS += test-ocache-small test-ocache-small-top test-ocache-mid test-ocache-full \
	test-ocache-full-random test-ocache-xstart test-ocache-miss-rate test-ocache-fill-rate

# Two MSHRs and eight contexts: exhaustion, direct reads, evictions, every directed case
test-ocache-small:
	@$(call SIM_TEST,test-ocache-small,$(OCACHE_FILES),tb,kn_ocache_bank,1,+test=all +rounds=10)

# The same from a random state of the switch, port and direct path registers
test-ocache-small-top:
	@$(call SIM_TEST,test-ocache-small-top,$(OCACHE_FILES),tb,kn_ocache,2,+test=all +rounds=10)

# Eight MSHRs, 32 contexts, 128 lines
test-ocache-mid:
	@$(call SIM_TEST,test-ocache-mid,$(OCACHE_FILES),tb,kn_ocache_bank,3,$(OCACHE_MID) +test=all +rounds=10)

# Full size: 128-target merge storms, 32 MSHRs per bank, 1,024 lines
test-ocache-full:
	@$(call SIM_TEST,test-ocache-full,$(OCACHE_FILES),tb,kn_ocache_bank,4,$(OCACHE_FULL) +test=all)

test-ocache-full-random:
	@$(call SIM_TEST,test-ocache-full-random,$(OCACHE_FILES),tb,kn_ocache,5,$(OCACHE_FULL) +test=random +rounds=12)

# Every register starts unknown, so reset alone must bring the cache up
test-ocache-xstart:
	@$(call SIM_TEST,test-ocache-xstart,$(OCACHE_FILES),tb,,6,+test=all +rounds=2)

# Line reads a cycle with every lookup a miss, returns held and returns flowing, at full size (each at least 1.4)
test-ocache-miss-rate:
	@$(call SIM_TEST,test-ocache-miss-rate,$(OCACHE_FILES),tb,kn_ocache,7,$(OCACHE_FULL) +test=miss_rate)

# Line returns a cycle on the two fill inputs, MSHR returns only and mostly direct (each at least 1.4), and the paired cases
test-ocache-fill-rate:
	@$(call SIM_TEST,test-ocache-fill-rate,$(OCACHE_FILES),tb,kn_ocache,8,$(OCACHE_FULL) +test=fill_rate)
