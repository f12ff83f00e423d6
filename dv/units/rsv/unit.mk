# Port reservation tests of the occurrence unit and the request path
UNIT_TESTS += test-rsv-two-places test-rsv-two-ports test-rsv-held-port

# A two-bucket step with both halves on one port, behind steady LF lookups
# for that port: the step must be picked within 1,000 cycles
test-rsv-two-places:
	@$(call SIM_TEST,test-rsv-two-places,dv/units/rsv/rsv_occ.f,tb_rsv_occ,kn_occ,91,$(call SIM_DEFINE,RSV_MODE=0))

# The same with the halves on two ports that free places in turn
test-rsv-two-ports:
	@$(call SIM_TEST,test-rsv-two-ports,dv/units/rsv/rsv_occ.f,tb_rsv_occ,kn_occ,92,$(call SIM_DEFINE,RSV_MODE=1))

# One port held for 5,000 cycles: LF lookups of the other bank for another
# port must keep going
test-rsv-held-port:
	@$(call SIM_TEST,test-rsv-held-port,dv/units/rsv/rsv_occ.f,tb_rsv_occ,kn_occ,93,$(call SIM_DEFINE,RSV_MODE=2))

# 12-mer and sample reads for free ports while another port is held for
# 5,000 cycles: each must leave within 50 cycles
UNIT_TESTS += test-rsv-side-held
test-rsv-side-held:
	@$(call SIM_TEST,test-rsv-side-held,dv/units/rsv/rsv_creq.f,tb_rsv_creq,kn_cluster_req,94)

# A one-bucket step behind LF lookups of the other bank for its port, which
# takes a read every fourth cycle: the step must be picked within 1,000 cycles
UNIT_TESTS += test-rsv-one-place
test-rsv-one-place:
	@$(call SIM_TEST,test-rsv-one-place,dv/units/rsv/rsv_occ.f,tb_rsv_occ,kn_occ,95,$(call SIM_DEFINE,RSV_MODE=3))

# Picks, releases and a 12-mer read meeting on one port's last places, then
# a reset with places reserved and reads on their way
UNIT_TESTS += test-rsv-creq-edges
test-rsv-creq-edges:
	@$(call SIM_TEST,test-rsv-creq-edges,dv/units/rsv/rsv_creq.f,tb_rsv_creq,kn_cluster_req,96,$(call SIM_DEFINE,RSV_CREQ_MODE=1))

# LF lookups of both banks on one port that takes a read every fourth cycle:
# each bank must get at least half of its fair share
UNIT_TESTS += test-rsv-lf-share
test-rsv-lf-share:
	@$(call SIM_TEST,test-rsv-lf-share,dv/units/rsv/rsv_occ.f,tb_rsv_occ,kn_occ,97,$(call SIM_DEFINE,RSV_MODE=4))

# Both banks and the aged slot taking places on one port at its limit: the
# modelled port queue never passes its last place
UNIT_TESTS += test-rsv-port-limit
test-rsv-port-limit:
	@$(call SIM_TEST,test-rsv-port-limit,dv/units/rsv/rsv_occ.f,tb_rsv_occ,kn_occ,98,$(call SIM_DEFINE,RSV_MODE=5))

# LF pairs of repeat seeds on one port for thousands of cycles: one place
# and one lookup a pair, and the port's count back to zero
UNIT_TESTS += test-rsv-lf-pairs
test-rsv-lf-pairs:
	@$(call SIM_TEST,test-rsv-lf-pairs,dv/units/rsv/rsv_occ.f,tb_rsv_occ,kn_occ,99,$(call SIM_DEFINE,RSV_MODE=6))

# Split steps aging on two full ports, then a held port released while a
# split step waits in the aged slot: every step finishes
UNIT_TESTS += test-rsv-split-aging
test-rsv-split-aging:
	@$(call SIM_TEST,test-rsv-split-aging,dv/units/rsv/rsv_occ.f,tb_rsv_occ,kn_occ,100,$(call SIM_DEFINE,RSV_MODE=7))

# Port 0 held for 5,000 cycles with split steps waiting on it: LF lookups
# for the other ports keep their rate
UNIT_TESTS += test-rsv-held-split
test-rsv-held-split:
	@$(call SIM_TEST,test-rsv-held-split,dv/units/rsv/rsv_occ.f,tb_rsv_occ,kn_occ,101,$(call SIM_DEFINE,RSV_MODE=8))
