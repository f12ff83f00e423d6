# Occurrence unit tests
UNIT_TESTS += test-occ-512 test-occ-4 test-occ-512-macros test-occ-4-seed test-occ-512-long \
	test-occ-lf-rate test-occ-same-port test-occ-last-places test-occ-ports-random

test-occ-512:
	@$(call SIM_TEST,test-occ-512,dv/units/occ/occ.f,tb_occ,kn_occ,51)

test-occ-4:
	@$(call SIM_TEST,test-occ-4,dv/units/occ/occ.f,tb_occ,kn_occ,52,$(call SIM_DEFINE,OCC_CONTEXTS=4))

test-occ-512-macros:
	@$(call SIM_TEST,test-occ-512-macros,dv/units/occ/occ_macros.f,tb_occ,kn_occ,53)

test-occ-4-seed:
	@$(call SIM_TEST,test-occ-4-seed,dv/units/occ/occ.f,tb_occ,kn_occ,54,$(call SIM_DEFINE,OCC_CONTEXTS=4))

test-occ-512-long:
	@$(call SIM_TEST,test-occ-512-long,dv/units/occ/occ.f,tb_occ,kn_occ,55,$(call SIM_DEFINE,OCC_RANDOM_JOBS=60000))

# LF steps on both lanes every cycle: at least 1.4 taken a cycle
test-occ-lf-rate:
	@$(call SIM_TEST,test-occ-lf-rate,dv/units/occ/occ.f,tb_occ,kn_occ,56,$(call SIM_DEFINE,OCC_LF_RATE=1) $(call SIM_DEFINE,OCC_RANDOM_JOBS=30000))

# A stream of lookups for one port whose room falls under it: the lookups of
# the same bank for other ports must still go within a few cycles
test-occ-same-port:
	@$(call SIM_TEST,test-occ-same-port,dv/units/occ/occ.f,tb_occ,kn_occ,57,$(call SIM_DEFINE,OCC_SAME_PORT=1))

# Two-bucket steps and both LF lanes going for the last places of two ports,
# and both banks going for the last place of one port
test-occ-last-places:
	@$(call SIM_TEST,test-occ-last-places,dv/units/occ/occ.f,tb_occ,kn_occ,58,$(call SIM_DEFINE,OCC_LAST_PLACES=1))

# Ports held and filled by side reads at random, random releases, errors and
# backpressure, for at least 20,000 cycles
test-occ-ports-random:
	@$(call SIM_TEST,test-occ-ports-random,dv/units/occ/occ.f,tb_occ,kn_occ,59,$(call SIM_DEFINE,OCC_PORTS_RANDOM=1))

# Search steps alone, with side reads that always wait for a slow port shared
# by the request path's rule: while steps wait for the closed port it opens
# within 27 of its reads
UNIT_TESTS += test-occ-steps-slow
test-occ-steps-slow:
	@$(call SIM_TEST,test-occ-steps-slow,dv/units/occ/occ.f,tb_occ,kn_occ,60,$(call SIM_DEFINE,OCC_STEPS_SLOW=1))
