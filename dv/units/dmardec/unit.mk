# Host DMA and read decoder tests
UNIT_TESTS += test-dmardec-directed test-dmardec-random test-dmardec-random-s3 \
	test-dmardec-reset

test-dmardec-directed:
	@$(call SIM_TEST,test-dmardec-directed,dv/units/dmardec/dmardec.f,tb_dmardec,kn_dma,1)

test-dmardec-random:
	@$(call SIM_TEST,test-dmardec-random,dv/units/dmardec/dmardec.f,tb_dmardec,kn_rdec,2,+random)

test-dmardec-random-s3:
	@$(call SIM_TEST,test-dmardec-random-s3,dv/units/dmardec/dmardec.f,tb_dmardec,kn_dma,3,+random)

test-dmardec-reset:
	@$(call SIM_TEST,test-dmardec-reset,dv/units/dmardec/dmardec.f,tb_dmardec,kn_rdec,4,+reset)
