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

# Re-seed fields: every bad pair, the limits, and the start headers of good batches
UNIT_TESTS += test-dmardec-reseed-directed test-dmardec-reseed-random

test-dmardec-reseed-directed:
	@$(call SIM_TEST,test-dmardec-reseed-directed,dv/units/dmardec/dmardec.f,tb_dmardec,kn_rdec,5,+reseed_cases)

# Random traffic with a bad re-seed pair in about a third of the batches
test-dmardec-reseed-random:
	@$(call SIM_TEST,test-dmardec-reseed-random,dv/units/dmardec/dmardec.f,tb_dmardec,kn_dma,6,+random +bad_reseed)

# Error events of a faulted ring: a second fetch error, overflows, RING_FAULT batches
UNIT_TESTS += test-dmardec-fault-events

test-dmardec-fault-events:
	@$(call SIM_TEST,test-dmardec-fault-events,dv/units/dmardec/dmardec.f,tb_dmardec,kn_dma,7,+fault_events)

# Doorbells past the ring size: each one reported, on a faulted ring too
UNIT_TESTS += test-dmardec-doorbell-events

test-dmardec-doorbell-events:
	@$(call SIM_TEST,test-dmardec-doorbell-events,dv/units/dmardec/dmardec.f,tb_dmardec,kn_dma,8,+doorbell_events)
