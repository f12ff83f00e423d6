# Top-level tests

TOP_TB_LIST := dv/tb/tb.f
TOP_TB_SOURCES := $(addprefix $(ROOT)/dv/model/,kn_genome.c kn_sais.c kn_index.c kn_search.c kn_dpi.c \
	kn_bwa.c)

# The reference model is built once as a library, since the simulator would compile its
# sources again in every run. Coverage builds take the sources.
TOP_TB_MODEL := $(if $(KN_COVERAGE),$(TOP_TB_SOURCES),$(call SIM_DPI_LIB,$(REFMODEL_LIB)))
TOP_SMALL := $(call SIM_DEFINE,TB_SMALL)

# Test name, seed, testbench test, extra words
TOP_TEST = $(call SIM_TEST,$(1),$(TOP_TB_LIST),tb,kn_top,$(2),+test=$(3) $(4) $(TOP_TB_MODEL))

TOP_TESTS += test-top-single test-top-single-full test-top-batch-sizes test-top-full-batch \
	test-top-rings test-top-lengths test-top-length-error test-top-n-lower test-top-sentinel \
	test-top-bucket-edge test-top-backpressure test-top-err-bucket test-top-err-kmer \
	test-top-err-length test-top-err-read-data test-top-err-result-write test-top-err-desc \
	test-top-desc-fault test-top-desc-fault-job test-top-desc-fault-job-full \
	test-top-desc-fault-irq test-top-desc-fault-irq-full \
	test-top-reset test-top-reset-strict test-top-index-regs test-top-cpl-credit \
	test-top-cpl-write-error test-top-ring-fault-irq test-top-random-s1 test-top-random-s2 \
	test-top-random-full \
	test-top-smem test-top-smem-r4 test-top-smem-list test-top-smem-full \
	test-top-full-batch-full test-top-abort test-top-abort-full test-top-dram-error-load \
	test-top-dram-error-load-full

# The full-size tests and the longest small ones run for minutes, so make test
# starts them first and the short tests fill the cores behind them
TESTS_FIRST += test-top-full-batch-full test-top-counters-full test-top-random-full \
	test-top-locate-random-full test-top-cover-stall-full test-top-abort-full \
	test-top-dram-error-load-full test-top-locate-dram-error-full test-top-smem-full \
	test-top-locate-abort-full test-top-cover-epochs-full test-top-locate-meet-full \
	test-top-single-full test-top-smem-list test-top-full-batch

# Count jobs, registers and interrupts
test-top-single:
	@$(call TOP_TEST,test-top-single,1,single,$(TOP_SMALL))

test-top-single-full:
	@$(call TOP_TEST,test-top-single-full,2,single)

test-top-batch-sizes:
	@$(call TOP_TEST,test-top-batch-sizes,3,batch_sizes,$(TOP_SMALL))

test-top-full-batch:
	@$(call TOP_TEST,test-top-full-batch,4,full_batch,$(TOP_SMALL) +genome=20000)

test-top-rings:
	@$(call TOP_TEST,test-top-rings,5,rings,$(TOP_SMALL))

test-top-lengths:
	@$(call TOP_TEST,test-top-lengths,6,lengths,$(TOP_SMALL))

test-top-length-error:
	@$(call TOP_TEST,test-top-length-error,7,length_error,$(TOP_SMALL))

test-top-n-lower:
	@$(call TOP_TEST,test-top-n-lower,8,n_lower,$(TOP_SMALL))

test-top-sentinel:
	@$(call TOP_TEST,test-top-sentinel,9,sentinel,$(TOP_SMALL))

test-top-bucket-edge:
	@$(call TOP_TEST,test-top-bucket-edge,10,bucket_edge,$(TOP_SMALL))

test-top-backpressure:
	@$(call TOP_TEST,test-top-backpressure,11,backpressure,$(TOP_SMALL))

test-top-random-s1:
	@$(call TOP_TEST,test-top-random-s1,12,random,$(TOP_SMALL) +rounds=2)

test-top-random-s2:
	@$(call TOP_TEST,test-top-random-s2,13,random,$(TOP_SMALL) +genome=50000 +rounds=2)

test-top-random-full:
	@$(call TOP_TEST,test-top-random-full,14,random,+rounds=1)

# Errors, faults, reset, index reload and completion credit
test-top-err-bucket:
	@$(call TOP_TEST,test-top-err-bucket,21,err_bucket,$(TOP_SMALL))

test-top-err-kmer:
	@$(call TOP_TEST,test-top-err-kmer,22,err_kmer,$(TOP_SMALL))

test-top-err-length:
	@$(call TOP_TEST,test-top-err-length,23,err_length,$(TOP_SMALL))

test-top-err-read-data:
	@$(call TOP_TEST,test-top-err-read-data,24,err_read_data,$(TOP_SMALL))

test-top-err-result-write:
	@$(call TOP_TEST,test-top-err-result-write,32,err_result_write,$(TOP_SMALL))

test-top-err-desc:
	@$(call TOP_TEST,test-top-err-desc,25,err_desc,$(TOP_SMALL))

test-top-desc-fault:
	@$(call TOP_TEST,test-top-desc-fault,26,desc_fault,$(TOP_SMALL))

test-top-desc-fault-job:
	@$(call TOP_TEST,test-top-desc-fault-job,33,desc_fault_job,$(TOP_SMALL))

test-top-desc-fault-job-full:
	@$(call TOP_TEST,test-top-desc-fault-job-full,34,desc_fault_job)

test-top-desc-fault-irq:
	@$(call TOP_TEST,test-top-desc-fault-irq,35,desc_fault_irq,$(TOP_SMALL))

test-top-desc-fault-irq-full:
	@$(call TOP_TEST,test-top-desc-fault-irq-full,36,desc_fault_irq)

test-top-reset:
	@$(call TOP_TEST,test-top-reset,27,reset,$(TOP_SMALL))

test-top-reset-strict:
	@$(call TOP_TEST,test-top-reset-strict,28,reset,$(TOP_SMALL) +strict_reset)

test-top-index-regs:
	@$(call TOP_TEST,test-top-index-regs,29,index_regs,$(TOP_SMALL) +index_reads=32)

test-top-cpl-credit:
	@$(call TOP_TEST,test-top-cpl-credit,30,cpl_credit,$(TOP_SMALL))

test-top-cpl-write-error:
	@$(call TOP_TEST,test-top-cpl-write-error,1,cpl_write_error,$(TOP_SMALL))

test-top-ring-fault-irq:
	@$(call TOP_TEST,test-top-ring-fault-irq,38,ring_fault_irq,$(TOP_SMALL))

test-top-abort:
	@$(call TOP_TEST,test-top-abort,61,abort,$(TOP_SMALL))

test-top-abort-full:
	@$(call TOP_TEST,test-top-abort-full,62,abort)

test-top-dram-error-load:
	@$(call TOP_TEST,test-top-dram-error-load,63,dram_error_load,$(TOP_SMALL))

test-top-dram-error-load-full:
	@$(call TOP_TEST,test-top-dram-error-load-full,64,dram_error_load,+load_batches=4)

# SMEM jobs
test-top-smem:
	@$(call TOP_TEST,test-top-smem,41,smem,$(TOP_SMALL))

test-top-smem-r4:
	@$(call TOP_TEST,test-top-smem-r4,42,smem_r4,$(TOP_SMALL))

test-top-smem-list:
	@$(call TOP_TEST,test-top-smem-list,43,smem_list,$(TOP_SMALL))

test-top-smem-full:
	@$(call TOP_TEST,test-top-smem-full,44,smem)

test-top-full-batch-full:
	@$(call TOP_TEST,test-top-full-batch-full,51,full_batch,+max_cycles=20000000)

# SMEM jobs with re-seeding on, at BWA-MEM's defaults for a minimum length of 19 and at the
# extremes of the descriptor fields
RESEED_DEFAULTS := +reseed_len=28 +reseed_width=10
RESEED_EXTREMES := +reseed_len=1 +reseed_width=65535

TOP_TESTS += test-top-smem-reseed test-top-smem-reseed-extreme test-top-smem-reseed-full
TESTS_FIRST += test-top-smem-reseed-full

test-top-smem-reseed:
	@$(call TOP_TEST,test-top-smem-reseed,131,smem,$(TOP_SMALL) $(RESEED_DEFAULTS))

test-top-smem-reseed-extreme:
	@$(call TOP_TEST,test-top-smem-reseed-extreme,132,smem,$(TOP_SMALL) $(RESEED_EXTREMES))

test-top-smem-reseed-full:
	@$(call TOP_TEST,test-top-smem-reseed-full,133,smem,$(RESEED_DEFAULTS))

# Cover points of the test plan
TOP_TESTS += test-top-cover-epochs test-top-cover-epochs-full test-top-cover-format \
	test-top-cover-stall test-top-cover-stall-full

test-top-cover-epochs:
	@$(call TOP_TEST,test-top-cover-epochs,101,cover_epochs,$(TOP_SMALL))

test-top-cover-epochs-full:
	@$(call TOP_TEST,test-top-cover-epochs-full,102,cover_epochs)

test-top-cover-format:
	@$(call TOP_TEST,test-top-cover-format,103,cover_format,$(TOP_SMALL))

test-top-cover-stall:
	@$(call TOP_TEST,test-top-cover-stall,104,cover_stall,$(TOP_SMALL))

test-top-cover-stall-full:
	@$(call TOP_TEST,test-top-cover-stall-full,105,cover_stall)

# Result writer against write responses in the cycle after their write
TOP_TESTS += test-top-ret-fast-b test-top-ret-race test-top-cover-epochs-fast-b \
	test-top-reset-fast-b

test-top-ret-fast-b:
	@$(call TOP_TEST,test-top-ret-fast-b,119,ret_fast_b,$(TOP_SMALL))

test-top-ret-race:
	@$(call TOP_TEST,test-top-ret-race,120,ret_race,$(TOP_SMALL))

test-top-cover-epochs-fast-b:
	@$(call TOP_TEST,test-top-cover-epochs-fast-b,121,cover_epochs,$(TOP_SMALL) +fast_b)

test-top-reset-fast-b:
	@$(call TOP_TEST,test-top-reset-fast-b,122,reset_load,$(TOP_SMALL) +fast_b +reset_on_write)

# Locate tests, and performance runs with the counter tests
-include $(ROOT)/dv/tb/top_locate.mk
-include $(ROOT)/dv/tb/top_slowport.mk
-include $(ROOT)/dv/tb/top_reseed.mk
-include $(ROOT)/dv/tb/top_reseed_err.mk
-include $(ROOT)/dv/tb/top_reseed_sweep.mk
# Last, since it makes every top-level test above wait for the model library
-include $(ROOT)/dv/tb/top_perf.mk
