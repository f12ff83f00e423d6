# Proofs of the library and unit properties, one target per proof task.
# Each proof writes build/formal/<name>.result, and the formal target in the
# top Makefile runs them in parallel and sums them up. Every bounded proof has
# a cover task of the same depth, which fails when a cover is not reached.

FORMAL_JOBS ?= 4
FORMAL_TIMEOUT ?= 900
FORMAL_DIR := $(ROOT)/dv/formal
FORMAL_PROOFS :=

# Proof: name, sby file in dv/formal, task
define FORMAL_PROOF
FORMAL_PROOFS += formal-$(1)
.PHONY: formal-$(1)
formal-$(1):
	@FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) $(FORMAL_DIR)/run_proof.sh $(BUILD)/formal/$(1) $(1) \
	  $(FORMAL_DIR)/$(2) $(3)
endef

$(eval $(call FORMAL_PROOF,fifo-flops-3,kn_lib.sby,fifo_flops_3))
$(eval $(call FORMAL_PROOF,fifo-flops-4,kn_lib.sby,fifo_flops_4))
$(eval $(call FORMAL_PROOF,fifo-ram,kn_lib.sby,fifo_ram))
$(eval $(call FORMAL_PROOF,fifo-ram-head,kn_lib.sby,fifo_ram_head))
$(eval $(call FORMAL_PROOF,skid,kn_lib.sby,skid))
$(eval $(call FORMAL_PROOF,rr-arb-3,kn_lib.sby,arb_3))
$(eval $(call FORMAL_PROOF,rr-arb-4,kn_lib.sby,arb_4))
$(eval $(call FORMAL_PROOF,mport,kn_mport.sby,bmc))
$(eval $(call FORMAL_PROOF,mport-cover,kn_mport.sby,cover))
$(eval $(call FORMAL_PROOF,ret-order,kn_ret.sby,bmc))
$(eval $(call FORMAL_PROOF,ret-order-cover,kn_ret.sby,cover))
$(eval $(call FORMAL_PROOF,ret-settled,kn_ret.sby,settled))
$(eval $(call FORMAL_PROOF,ret-settled-cover,kn_ret.sby,settled_cover))
$(eval $(call FORMAL_PROOF,ret-epoch,kn_ret.sby,epoch))
$(eval $(call FORMAL_PROOF,ret-epoch-cover,kn_ret.sby,epoch_cover))
$(eval $(call FORMAL_PROOF,ret-reuse,kn_ret.sby,reuse))
$(eval $(call FORMAL_PROOF,ret-reuse-cover,kn_ret.sby,reuse_cover))
$(eval $(call FORMAL_PROOF,occ-lookup,kn_occ.sby,bmc))
$(eval $(call FORMAL_PROOF,occ-lookup-cover,kn_occ.sby,cover))
$(eval $(call FORMAL_PROOF,occ-lane,kn_occ_lane.sby,bmc))
$(eval $(call FORMAL_PROOF,occ-lane-cover,kn_occ_lane.sby,cover))
$(eval $(call FORMAL_PROOF,occ-update,kn_occ_update.sby,prove))
$(eval $(call FORMAL_PROOF,occ-update-cover,kn_occ_update.sby,cover))
$(eval $(call FORMAL_PROOF,creq-places,kn_cluster_req.sby,bmc))
$(eval $(call FORMAL_PROOF,creq-places-cover,kn_cluster_req.sby,cover))
$(eval $(call FORMAL_PROOF,walk-bank,kn_loc_walk_bank.sby,bmc))
$(eval $(call FORMAL_PROOF,walk-bank-cover,kn_loc_walk_bank.sby,cover))
$(eval $(call FORMAL_PROOF,ocache-bank,kn_ocache_bank.sby,bmc))
$(eval $(call FORMAL_PROOF,ocache-bank-cover,kn_ocache_bank.sby,cover))
$(eval $(call FORMAL_PROOF,ready-lists,kn_ready_lists.sby,safety))
$(eval $(call FORMAL_PROOF,ready-lists-two-reads,kn_ready_lists.sby,safety_two_reads))
$(eval $(call FORMAL_PROOF,ready-lists-bounds,kn_ready_lists.sby,bounds))
$(eval $(call FORMAL_PROOF,ready-lists-bounds-cover,kn_ready_lists.sby,cover))
$(eval $(call FORMAL_PROOF,creq-pick-wait,kn_cluster_req_wait.sby,pick))
$(eval $(call FORMAL_PROOF,creq-pick-wait-cover,kn_cluster_req_wait.sby,cover))
