# make pnr: synthesis, layout, report check and equivalence of each unit
#
# make pnr runs every unit of flow/units.mk, PNR_JOBS at a time with
# NUM_CORES threads each, and fails if any fails. make pnr UNIT=kn_err runs
# one. pnr-check and pnr-equiv redo the last two steps of one unit on its
# earlier layout.

include $(ROOT)/flow/units.mk

NUM_CORES ?= 3
PNR_JOBS ?= 1

# The longest layouts start first when several units run at once
PNR_LONG := kn_cluster kn_occ_lane kn_ret kn_ocache_bank
PNR_ORDER := $(foreach unit,$(PNR_LONG),$(filter $(unit),$(PNR_UNITS))) \
  $(filter-out $(PNR_LONG),$(PNR_UNITS))
PNR_BUILD := $(BUILD)/pnr
PNR_FLOW_RESULTS = $(PNR_BUILD)/$(1)/flow/results/asap7/$(1)/base
PNR_FLOW_REPORTS = $(PNR_BUILD)/$(1)/flow/reports/asap7/$(1)/base
PNR_FLOW_LOGS = $(PNR_BUILD)/$(1)/flow/logs/asap7/$(1)/base

.PHONY: pnr pnr-unit pnr-synth pnr-layout pnr-check pnr-equiv

pnr:
	@status=0; printf '%s\n' $(or $(UNIT),$(PNR_ORDER)) | \
	  xargs -P $(PNR_JOBS) -I '{}' $(MAKE) --no-print-directory pnr-unit UNIT='{}' || status=1; \
	for unit in $(or $(UNIT),$(PNR_UNITS)); do \
	  cat $(PNR_BUILD)/$$unit/result.txt 2> /dev/null || echo "$$unit: no result"; \
	done; \
	if [ $$status -eq 0 ]; then echo "pnr: passed"; else echo "pnr: FAILED"; exit 1; fi

pnr-unit:
	@rm -f $(PNR_BUILD)/$(UNIT)/result.txt
	@status=0; for step in synth layout check equiv; do \
	  $(MAKE) --no-print-directory pnr-$$step UNIT=$(UNIT) || { status=1; break; }; \
	done; \
	if [ $$status -ne 0 ]; then \
	  echo "$(UNIT): FAILED" > $(PNR_BUILD)/$(UNIT)/result.txt; \
	  cat $(PNR_BUILD)/$(UNIT)/summary.txt >> $(PNR_BUILD)/$(UNIT)/result.txt 2> /dev/null; exit 1; \
	fi
	@{ echo "$(UNIT): passed"; cat $(PNR_BUILD)/$(UNIT)/summary.txt; } > $(PNR_BUILD)/$(UNIT)/result.txt

# Synthesis with its stages kept for the equivalence check. A negative
# estimate stops nothing here, because the routed timing is the gate.
pnr-synth:
	@test -n "$(UNIT)" || { echo "pnr: give UNIT=kn_<unit>"; exit 1; }
	@rm -rf $(PNR_BUILD)/$(UNIT)/synth $(PNR_BUILD)/$(UNIT)/stages
	@SYNTH_THREADS=$(NUM_CORES) SYNTH_STAGES=$(PNR_BUILD)/$(UNIT)/stages \
	  $(SYNTH_RUN) $(UNIT) $(PNR_BUILD)/$(UNIT)/synth $(PNR_PARAMETERS_$(UNIT)) || true
	@test -s $(PNR_BUILD)/$(UNIT)/synth/netlist.v || { echo "pnr $(UNIT): no netlist"; exit 1; }

pnr-layout:
	@rm -rf $(PNR_BUILD)/$(UNIT)/flow
	@mkdir -p $(PNR_BUILD)/$(UNIT)/flow
	@echo "pnr $(UNIT): layout (log $(PNR_BUILD)/$(UNIT)/flow.log)"
	@cd $(PNR_BUILD)/$(UNIT)/flow && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
	  $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/flow/config.mk \
	  WORK_HOME=$(PNR_BUILD)/$(UNIT)/flow PNR_UNIT=$(UNIT) PNR_FOLDER=$(PNR_BUILD)/$(UNIT) \
	  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(NUM_CORES) finish > $(PNR_BUILD)/$(UNIT)/flow.log 2>&1 || \
	  { tail -20 $(PNR_BUILD)/$(UNIT)/flow.log; echo "pnr $(UNIT): layout FAILED"; exit 1; }

pnr-check:
	@$(ROOT)/scripts/check_pnr.sh $(call PNR_FLOW_REPORTS,$(UNIT)) $(call PNR_FLOW_LOGS,$(UNIT)) \
	  $(PNR_BUILD)/$(UNIT)/summary.txt "$(PNR_INSERTION_WC_$(UNIT))" "$(PNR_INSERTION_BC_$(UNIT))"

pnr-equiv:
	@$(EQUIV_RUN) $(UNIT) $(PNR_BUILD)/$(UNIT)/equiv $(call PNR_FLOW_RESULTS,$(UNIT))/6_final.v \
	  $(PNR_BUILD)/$(UNIT)/stages $(PNR_PARAMETERS_$(UNIT)) && \
	  echo "equivalence equal" >> $(PNR_BUILD)/$(UNIT)/summary.txt || \
	  { echo "equivalence FAILED" >> $(PNR_BUILD)/$(UNIT)/summary.txt; exit 1; }
