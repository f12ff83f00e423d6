# Locate tests

TOP_TESTS += test-top-locate test-top-locate-cap test-top-locate-overflow \
	test-top-locate-err-sample

test-top-locate:
	@$(call TOP_TEST,test-top-locate,45,locate,$(TOP_SMALL))

test-top-locate-cap:
	@$(call TOP_TEST,test-top-locate-cap,46,locate_cap,$(TOP_SMALL))

test-top-locate-overflow:
	@$(call TOP_TEST,test-top-locate-overflow,47,locate_overflow,$(TOP_SMALL))

test-top-locate-err-sample:
	@$(call TOP_TEST,test-top-locate-err-sample,48,locate_err_sample,$(TOP_SMALL))
