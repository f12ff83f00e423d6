# Register file, error unit and result writer tests
UNIT_TESTS += test-hostret-regs test-hostret-regs-s2 test-hostret-regs-strobes test-hostret-ret \
	test-hostret-ret-s2 test-hostret-ret-full test-hostret-ret-ctx2 test-hostret-ret-cl4 \
	test-hostret-ret-abort-many

test-hostret-regs:
	$(call SIM_TEST,test-hostret-regs,dv/units/hostret/hostret.f,tb_host,kn_host,1)

test-hostret-regs-s2:
	$(call SIM_TEST,test-hostret-regs-s2,dv/units/hostret/hostret.f,tb_host,kn_host,2)

# The same, then writes without byte 0 strobed and contig start reads
test-hostret-regs-strobes:
	$(call SIM_TEST,test-hostret-regs-strobes,dv/units/hostret/hostret.f,tb_host,kn_host,3,+strobes)
test-hostret-ret:
	$(call SIM_TEST,test-hostret-ret,dv/units/hostret/hostret.f,tb_ret,kn_ret,1)

test-hostret-ret-s2:
	$(call SIM_TEST,test-hostret-ret-s2,dv/units/hostret/hostret.f,tb_ret,kn_ret,2)

test-hostret-ret-full:
	$(call SIM_TEST,test-hostret-ret-full,dv/units/hostret/hostret.f,tb_ret,kn_ret,3,$(call SIM_DEFINE,TB_EPOCHS=128))

test-hostret-ret-ctx2:
	$(call SIM_TEST,test-hostret-ret-ctx2,dv/units/hostret/hostret.f,tb_ret,kn_ret,4,$(call SIM_DEFINE,TB_CONTEXTS=2))

test-hostret-ret-cl4:
	$(call SIM_TEST,test-hostret-ret-cl4,dv/units/hostret/hostret.f,tb_ret,kn_ret,5,$(call SIM_DEFINE,TB_CLUSTERS=4))
# The abort phase with more than half of the epochs open, and summaries of
# N_IN_PATTERN and HOST_ERROR
test-hostret-ret-abort-many:
	$(call SIM_TEST,test-hostret-ret-abort-many,dv/units/hostret/hostret.f,tb_ret,kn_ret,6,+abort_many)
