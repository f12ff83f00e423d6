# Netlist tests: a count job on the synthesized top at a reduced size
#
# make netlist synthesizes kn_top at the sizes below, then runs the count job
# of dv/tests/cases/netlist_count.vh in the simulator and in Icarus Verilog.
# test-netlist-count-rtl runs the same job on the RTL at the same sizes.
# make netlist-case rewrites the job from the reference model.

# Every parameter of kn_top is listed, because the RTL run defines each one
NETLIST_PARAMETERS := CLUSTERS=1 CONTEXTS=4 LIST_DEPTH=16 LINES=64 MSHRS=2 PORT_IDS=8 \
  WALKS=4 EPOCHS=8 CONTIGS=256
NETLIST_BUILD := $(BUILD)/netlist
NETLIST := $(NETLIST_BUILD)/synth/netlist.v
NETLIST_CELLS := $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
NETLIST_SOURCES := $(NETLIST_CELLS) $(addprefix $(ROOT)/rtl/lib/macros/,$(shell grep -v '^//' \
	$(ROOT)/rtl/lib/macros/macros.f)) $(NETLIST) $(ROOT)/dv/netlist/tb_netlist.v
NETLIST_INCLUDES := $(ROOT)/rtl $(ROOT)/dv/tests/cases
NETLIST_ICARUS_TIMEOUT ?= 3000

# Units counted apart by netlist-units; kn_cluster's own logic falls to kn_top
NETLIST_UNITS := kn_host kn_dma kn_rdec kn_ret kn_loc_contig kn_err kn_count_sum kn_mport \
  kn_ctx kn_occ kn_ocache kn_cluster_fill kn_cluster_req kn_kmer kn_loc_walk

.PHONY: netlist netlist-synth netlist-units netlist-case test-netlist-count test-netlist-count-icarus \
  test-netlist-count-rtl

netlist: netlist-synth
	@$(MAKE) --no-print-directory test-netlist-count-rtl test-netlist-count test-netlist-count-icarus
	@$(ROOT)/scripts/test_summary.sh $(BUILD)/test test-netlist-count-rtl test-netlist-count \
	  test-netlist-count-icarus

netlist-synth:
	@SYNTH_THREADS=$(SYNTH_THREADS) $(SYNTH_RUN) kn_top $(NETLIST_BUILD)/synth $(NETLIST_PARAMETERS) || \
	  test -s $(NETLIST)

# The count stands even where the kept borders cost the clock a few picoseconds
netlist-units:
	@rm -f $(NETLIST_BUILD)/units/units.txt
	@SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_KEEP="$(NETLIST_UNITS)" $(SYNTH_RUN) kn_top \
	  $(NETLIST_BUILD)/units $(NETLIST_PARAMETERS) || test -s $(NETLIST_BUILD)/units/units.txt
	@column -t $(NETLIST_BUILD)/units/units.txt

test-netlist-count:
	@$(RUN_TEST) $(BUILD)/test/$@ $@ $(TEST_TIMEOUT) -- $(NETLIST_SIM) \
	  $(addprefix +incdir+,$(NETLIST_INCLUDES)) $(NETLIST_SOURCES) $(call SIM_TOP,tb_netlist)

test-netlist-count-icarus:
	@$(RUN_TEST) $(BUILD)/test/$@ $@ $(NETLIST_ICARUS_TIMEOUT) -- sh -c '$(NETLIST_ICARUS_BUILD) \
	  $(addprefix -I,$(NETLIST_INCLUDES)) -s tb_netlist -o tb_netlist.vvp $(NETLIST_SOURCES) && \
	  $(NETLIST_ICARUS_RUN) tb_netlist.vvp'

test-netlist-count-rtl:
	@$(RUN_TEST) $(BUILD)/test/$@ $@ $(TEST_TIMEOUT) -- $(SIM_RUN) $(SIM_FLAGS) \
	  $(call SIM_DEFINE,TB_RTL) $(foreach parameter,$(NETLIST_PARAMETERS),$(call SIM_DEFINE,NETLIST_$(parameter))) \
	  $(addprefix +incdir+,$(NETLIST_INCLUDES)) $(call SIM_FILELIST,$(ROOT)/rtl/kn_top.f) \
	  $(ROOT)/dv/netlist/tb_netlist.v $(call SIM_TOP,tb_netlist)

netlist-case:
	@mkdir -p $(NETLIST_BUILD)
	$(REFMODEL_CC) $(REFMODEL_CFLAGS) -I$(REFMODEL_DIR) -o $(NETLIST_BUILD)/gen_count_job \
	  $(ROOT)/dv/netlist/gen_count_job.c $(REFMODEL_SOURCES)
	$(NETLIST_BUILD)/gen_count_job $(ROOT)/dv/tests/cases/netlist_count.vh
