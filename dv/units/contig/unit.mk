# kn_loc_contig tests
UNIT_TESTS += test-contig-random test-contig-small test-contig-tiny test-contig-reset \
	test-contig-rate

test-contig-random:
	@$(call SIM_TEST,test-contig-random,dv/units/contig/contig.f,tb_contig,kn_loc_contig,61)

test-contig-small:
	@$(call SIM_TEST,test-contig-small,dv/units/contig/contig.f,tb_contig,kn_loc_contig,62,$(call SIM_DEFINE,TB_CONTIGS=16))

test-contig-tiny:
	@$(call SIM_TEST,test-contig-tiny,dv/units/contig/contig.f,tb_contig,kn_loc_contig,63,$(call SIM_DEFINE,TB_CONTIGS=2))

test-contig-reset:
	@$(call SIM_TEST,test-contig-reset,dv/units/contig/contig.f,tb_contig,kn_loc_contig,64,$(call SIM_DEFINE,TEST_RESET))

test-contig-rate:
	@$(call SIM_TEST,test-contig-rate,dv/units/contig/contig.f,tb_contig,kn_loc_contig,65,$(call SIM_DEFINE,TEST_RATE))
