# kn_cluster_req tests
UNIT_TESTS += test-creq-random test-creq-rate test-creq-full test-creq-hold test-creq-last-place

test-creq-random:
	@$(call SIM_TEST,test-creq-random,dv/units/creq/creq.f,tb_creq,kn_cluster_req,81)

test-creq-rate:
	@$(call SIM_TEST,test-creq-rate,dv/units/creq/creq.f,tb_creq,kn_cluster_req,82,$(call SIM_DEFINE,TEST_RATE))

test-creq-full:
	@$(call SIM_TEST,test-creq-full,dv/units/creq/creq.f,tb_creq,kn_cluster_req,83,$(call SIM_DEFINE,TEST_FULL))

test-creq-hold:
	@$(call SIM_TEST,test-creq-hold,dv/units/creq/creq.f,tb_creq,kn_cluster_req,84,$(call SIM_DEFINE,TEST_HOLD))

# Both banks and both side sources on one port with its last place in play,
# and a bound on a side read's wait
test-creq-last-place:
	@$(call SIM_TEST,test-creq-last-place,dv/units/creq/creq.f,tb_creq,kn_cluster_req,85,$(call SIM_DEFINE,TEST_LAST_PLACE))

# Every requester and both side sources on one slow port, with one cycle's
# picks taking the most places: the queue never overflows and a side read's
# wait stays bounded
UNIT_TESTS += test-creq-headroom
test-creq-headroom:
	@$(call SIM_TEST,test-creq-headroom,dv/units/creq/creq.f,tb_creq,kn_cluster_req,86,$(call SIM_DEFINE,TEST_HEADROOM))

# Steady bank reads on both paths against 12-mer and sample reads that always
# wait: the paths pass their turn, so each bank read is held back at most one
# cycle in two and the side reads take both paths
UNIT_TESTS += test-creq-turn
test-creq-turn:
	@$(call SIM_TEST,test-creq-turn,dv/units/creq/creq.f,tb_creq,kn_cluster_req,87,$(call SIM_DEFINE,TEST_TURN))

# Picks alone, both kinds and side reads alone in turn on one slow port: the
# credit and the gate follow the rule cycle by cycle, and a side read enters
# past waiting picks only on credit
UNIT_TESTS += test-creq-credit
test-creq-credit:
	@$(call SIM_TEST,test-creq-credit,dv/units/creq/creq.f,tb_creq,kn_cluster_req,88,$(call SIM_DEFINE,TEST_CREDIT))
