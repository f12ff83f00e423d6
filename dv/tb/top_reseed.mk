# Re-seeding tests

# The directed tests plant the structures they need into the genome, so they run at any
# genome seed, for example make test-top-reseed-s1 RESEED_GENOME_SEED=3
RESEED_GENOME_SEED ?= 15
RESEED_SMALL = $(TOP_SMALL) +model_seed=$(RESEED_GENOME_SEED)

TOP_TESTS += test-top-reseed-s1 test-top-reseed-s2 test-top-reseed-overflow test-top-reseed-list \
	test-top-reseed-result-overflow test-top-reseed-slverr test-top-reseed-abort \
	test-top-reseed-reset test-top-reseed-desc test-top-reseed-n

test-top-reseed-s1:
	@$(call TOP_TEST,test-top-reseed-s1,131,reseed_s1,$(RESEED_SMALL))

test-top-reseed-s2:
	@$(call TOP_TEST,test-top-reseed-s2,132,reseed_s2,$(RESEED_SMALL))

test-top-reseed-overflow:
	@$(call TOP_TEST,test-top-reseed-overflow,133,reseed_overflow,$(RESEED_SMALL))

test-top-reseed-list:
	@$(call TOP_TEST,test-top-reseed-list,134,reseed_list,$(RESEED_SMALL))

test-top-reseed-result-overflow:
	@$(call TOP_TEST,test-top-reseed-result-overflow,135,reseed_result_overflow,$(RESEED_SMALL))

test-top-reseed-slverr:
	@$(call TOP_TEST,test-top-reseed-slverr,136,reseed_slverr,$(RESEED_SMALL))

test-top-reseed-abort:
	@$(call TOP_TEST,test-top-reseed-abort,137,reseed_abort,$(RESEED_SMALL))

test-top-reseed-reset:
	@$(call TOP_TEST,test-top-reseed-reset,138,reseed_reset,$(RESEED_SMALL))

test-top-reseed-desc:
	@$(call TOP_TEST,test-top-reseed-desc,139,reseed_desc,$(RESEED_SMALL))

test-top-reseed-n:
	@$(call TOP_TEST,test-top-reseed-n,140,reseed_n,$(RESEED_SMALL))

# Deliberate test bug on a copy: the containment test keeps the read's last
# output into a re-seed search, in the context unit and in the model alike.
# The model then agrees with the design, so only the comparison with the plain
# BWA-MEM rounds can catch it, and the S1 reads must fail on it alone.
TOP_TESTS += test-top-reseed-keep-last
test-top-reseed-keep-last:
	@$(RUN_TEST) $(BUILD)/test/$@ $@ $(TEST_TIMEOUT) -- $(ROOT)/dv/tb/test_bug.sh \
	  $(ROOT)/dv/tests/cases/reseed_keep_last.patch test-top-reseed-s1 \
	  'records differ from the plain BWA-MEM rounds' 'record [0-9]+: .*, expected'
