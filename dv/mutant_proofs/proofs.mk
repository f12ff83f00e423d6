# Equivalence proofs of the mutants that no test can catch, one folder per row
MUTANT_PROOFS := $(sort $(notdir $(patsubst %/,%,$(dir $(wildcard $(ROOT)/dv/mutant_proofs/M*/M*.eqy)))))
MUTANT_PROOF_JOBS ?= 2
MUTANT_PROOF_TIMEOUT ?= 3600

.PHONY: mutant-proofs

mutant-proofs:
	@MUTANT_PROOF_JOBS=$(MUTANT_PROOF_JOBS) MUTANT_PROOF_TIMEOUT=$(MUTANT_PROOF_TIMEOUT) \
	  $(ROOT)/dv/mutant_proofs/prove.sh $(BUILD)/survivors/proofs $(if $(PROOF),$(PROOF),$(MUTANT_PROOFS))
