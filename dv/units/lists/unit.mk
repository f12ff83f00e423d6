# kn_ready_lists tests, one a size: entries, lists and data width
LISTS_SIZE = $(call SIM_DEFINE,LISTS_ENTRIES=$(1)) $(call SIM_DEFINE,LISTS_LISTS=$(2)) \
	$(call SIM_DEFINE,LISTS_WIDTH=$(3))

UNIT_TESTS += test-lists-8x2 test-lists-8x4 test-lists-512x4 test-lists-256x8 test-lists-1024x4

test-lists-8x2:
	@$(call SIM_TEST,test-lists-8x2,dv/units/lists/lists.f,tb_lists,kn_ready_lists,91,$(call LISTS_SIZE,8,2,5))

test-lists-8x4:
	@$(call SIM_TEST,test-lists-8x4,dv/units/lists/lists.f,tb_lists,kn_ready_lists,92,$(call LISTS_SIZE,8,4,7))

test-lists-512x4:
	@$(call SIM_TEST,test-lists-512x4,dv/units/lists/lists.f,tb_lists,kn_ready_lists,93,$(call LISTS_SIZE,512,4,74))

test-lists-256x8:
	@$(call SIM_TEST,test-lists-256x8,dv/units/lists/lists.f,tb_lists,kn_ready_lists,94,$(call LISTS_SIZE,256,8,40))

test-lists-1024x4:
	@$(call SIM_TEST,test-lists-1024x4,dv/units/lists/lists.f,tb_lists,kn_ready_lists,95,$(call LISTS_SIZE,1024,4,34))

# The same with two RAM copies, as for two takes a cycle
UNIT_TESTS += test-lists-8x4-two-reads test-lists-256x8-two-reads

test-lists-8x4-two-reads:
	@$(call SIM_TEST,test-lists-8x4-two-reads,dv/units/lists/lists.f,tb_lists,kn_ready_lists,96,$(call LISTS_SIZE,8,4,7) $(call SIM_DEFINE,LISTS_READS=2))

test-lists-256x8-two-reads:
	@$(call SIM_TEST,test-lists-256x8-two-reads,dv/units/lists/lists.f,tb_lists,kn_ready_lists,97,$(call LISTS_SIZE,256,8,40) $(call SIM_DEFINE,LISTS_READS=2))

# The data RAM from macro tiles, whose models lose the output after a cycle without a read
UNIT_TESTS += test-lists-512x4-macros test-lists-256x8-two-reads-macros

test-lists-512x4-macros:
	@$(call SIM_TEST,test-lists-512x4-macros,dv/units/lists/lists_macros.f,tb_lists,kn_ready_lists,98,$(call LISTS_SIZE,512,4,74))

test-lists-256x8-two-reads-macros:
	@$(call SIM_TEST,test-lists-256x8-two-reads-macros,dv/units/lists/lists_macros.f,tb_lists,kn_ready_lists,99,$(call LISTS_SIZE,256,8,40) $(call SIM_DEFINE,LISTS_READS=2))
