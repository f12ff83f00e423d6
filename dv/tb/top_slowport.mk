# Slow DRAM port

# Port 1's ARREADY low on 83% of the cycles in which the DRAM model would raise it (ready on
# about 15%) through a locate-heavy mix on the 400 kb genome of the hold tests
TOP_TESTS += test-top-slow-port-locate

test-top-slow-port-locate:
	@$(call TOP_TEST,test-top-slow-port-locate,125,slow_port,$(LOCATE_WIDE) +genome=400000 \
	  +slow_port=1 +slow_pct=83)
