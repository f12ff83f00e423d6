# kn_mport tests
UNIT_TESTS += test-mport-random test-mport-exhaust test-mport-reorder test-mport-backpressure \
	test-mport-slverr test-mport-reset test-mport-rate

test-mport-random:
	@$(call SIM_TEST,test-mport-random,dv/units/mport/mport.f,tb_mport,kn_mport,51)

test-mport-exhaust:
	@$(call SIM_TEST,test-mport-exhaust,dv/units/mport/mport.f,tb_mport,kn_mport,52,$(call SIM_DEFINE,TEST_EXHAUST))

test-mport-reorder:
	@$(call SIM_TEST,test-mport-reorder,dv/units/mport/mport.f,tb_mport,kn_mport,53,$(call SIM_DEFINE,TEST_REORDER))

test-mport-backpressure:
	@$(call SIM_TEST,test-mport-backpressure,dv/units/mport/mport.f,tb_mport,kn_mport,54,$(call SIM_DEFINE,TEST_BACKPRESSURE))

test-mport-slverr:
	@$(call SIM_TEST,test-mport-slverr,dv/units/mport/mport.f,tb_mport,kn_mport,55,$(call SIM_DEFINE,TEST_SLVERR))

test-mport-reset:
	@$(call SIM_TEST,test-mport-reset,dv/units/mport/mport.f,tb_mport,kn_mport,56,$(call SIM_DEFINE,TEST_RESET))

test-mport-rate:
	@$(call SIM_TEST,test-mport-rate,dv/units/mport/mport.f,tb_mport,kn_mport,57,$(call SIM_DEFINE,TEST_RATE) $(call SIM_DEFINE,FULL_SIZE))
