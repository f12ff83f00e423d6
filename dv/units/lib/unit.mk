# Library tests
UNIT_TESTS += test-lib-fifo test-lib-skid test-lib-arb test-lib-ram test-lib-ram-macros \
	test-lib-fifo-macros

test-lib-fifo:
	@$(call SIM_TEST,test-lib-fifo,dv/units/lib/lib.f,tb_lib_fifo,kn_fifo,11)

test-lib-fifo-macros:
	@$(call SIM_TEST,test-lib-fifo-macros,dv/units/lib/lib_macros.f,tb_lib_fifo,kn_fifo,12)

test-lib-skid:
	@$(call SIM_TEST,test-lib-skid,dv/units/lib/lib.f,tb_lib_skid,kn_skid,21)

test-lib-arb:
	@$(call SIM_TEST,test-lib-arb,dv/units/lib/lib.f,tb_lib_arb,kn_rr_arb,31)

test-lib-ram:
	@$(call SIM_TEST,test-lib-ram,dv/units/lib/lib.f,tb_lib_ram,kn_ram_1rw,41)

test-lib-ram-macros:
	@$(call SIM_TEST,test-lib-ram-macros,dv/units/lib/lib_macros.f,tb_lib_ram,kn_ram_1r1w,42)
