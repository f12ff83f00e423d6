# Slow DRAM port

# Port 1's ARREADY low on 83% of the cycles in which the DRAM model would raise it (ready on
# about 15%) through a locate-heavy mix on the 400 kb genome of the hold tests
TOP_TESTS += test-top-slow-port-locate

test-top-slow-port-locate:
	@$(call TOP_TEST,test-top-slow-port-locate,125,slow_port,$(LOCATE_WIDE) +genome=400000 \
	  +slow_port=1 +slow_pct=83)

# Port 1 ready on about 3% of cycles, below the 16 reads in flight that its IDs allow at 200
# to 400 cycles each, so that ARREADY and not the IDs limits it. On the 40 kb genome the
# searches mostly hit the caches, and with every row sampled and a cap of 160 each position
# is one sample read, so the walks keep sample reads waiting for the port beside the 12-mer
# reads.
TOP_TESTS += test-top-slow-port-ready
test-top-slow-port-ready:
	@$(call TOP_TEST,test-top-slow-port-ready,126,slow_port,$(LOCATE_WIDE) +genome=40000 \
	  +sample_shift=0 +hold_reads=48 +hold_cap=160 +slow_port=1 +slow_pct=97 +slow_ready_limited)

# Deliberate test bug: the request path before the port was shared, in a copy, must fail the
# ARREADY-limited run by the pick wait bound. Beside it only the share criteria may fail
# (bucket reads, places, and the cycles with both kinds waiting, which are few when side
# reads never wait). The quiet pattern takes every checker message but the two forms of the
# pick bound: the request path checker's "picks waited" and its property file's "port N
# picks waited".
TOP_TESTS += test-top-slow-port-old-share
test-top-slow-port-old-share:
	@$(RUN_TEST) $(BUILD)/test/$@ $@ $(TEST_TIMEOUT) -- $(ROOT)/dv/tb/test_bug.sh \
	  $(ROOT)/dv/tests/cases/slowport_old_share.patch test-top-slow-port-ready \
	  'kn_cluster_req_chk: picks waited [0-9]+ reads of port [0-9]+ for it to open' \
	  'mismatch at cycle [0-9]+: (watchdog|batch|ring|counter|the work|port [0-9]+ (took no|offered no)|a token)|ERROR: .*_(chk|props)\.sv:[0-9]+: ([^k]|k[^n]|kn[^_]|kn_[a-z_]+[^a-z_:]|kn_([^c]|c[^l]|cl[^u]|clu[^s]|clus[^t]|clust[^e]|cluste[^r]|cluster[^_]|cluster_[^r]|cluster_r[^e]|cluster_re[^q]|cluster_req[^_])|kn_cluster_req_chk: ([^p]|p[^i])|kn_cluster_req_props: ([^p]|p[^o]|port [0-9]+ [^p])|kn_cluster_req_[a-z]*[^ks]: )'
