# Slow DRAM port

# Port 1's ARREADY low on 83% of the cycles in which the DRAM model would raise it (ready on
# about 15%) through a locate-heavy mix on the 400 kb genome of the hold tests
TOP_TESTS += test-top-slow-port-locate

test-top-slow-port-locate:
	@$(call TOP_TEST,test-top-slow-port-locate,125,slow_port,$(LOCATE_WIDE) +genome=400000 \
	  +slow_port=1 +slow_pct=83)

# Deliberate test bug: the request path before the port was shared, in a copy, must fail the
# slow-port run by its share of bucket reads or of places, and by nothing else
TOP_TESTS += test-top-slow-port-old-share
test-top-slow-port-old-share:
	@$(RUN_TEST) $(BUILD)/test/$@ $@ $(TEST_TIMEOUT) -- $(ROOT)/dv/tb/test_bug.sh \
	  $(ROOT)/dv/tests/cases/slowport_old_share.patch test-top-slow-port-locate \
	  'bucket reads were [0-9]+ of port [0-9]+.s [0-9]+ reads|picks took [0-9]+ of [0-9]+ places of port' \
	  'mismatch at cycle [0-9]+: (watchdog|batch|ring|counter|the work|only|port [0-9]+ took no)|ERROR: .*_chk'
