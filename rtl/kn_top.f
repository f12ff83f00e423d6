// Shipped build: library, units and kn_top (paths relative to this file)
+incdir+.
-F lib/lib.f
// Units and kn_top are listed below this line
kn_host.v
kn_err.v
kn_ret_out.v
kn_ret_cpl.v
kn_ret_room.v
kn_ret_place.v
kn_ret_pos.v
kn_ret_loc.v
kn_ret_epoch.v
kn_ret_report.v
kn_ret.v
kn_dma.v
kn_rdec_check.v
kn_rdec_fetch.v
kn_rdec_send.v
kn_rdec.v
kn_mport.v
kn_kmer.v
kn_ctx_event.v
kn_ctx_read.v
kn_ctx_prep.v
kn_ctx_decide.v
kn_ctx_payload.v
kn_ctx_issue.v
kn_ctx.v
kn_occ_update.v
kn_occ_lane.v
kn_occ_step.v
kn_occ_lf.v
kn_occ_pick.v
kn_occ.v
kn_ocache_chain.v
kn_ocache_data.v
kn_ocache_mshr.v
kn_ocache_bank.v
kn_ocache.v
kn_loc_walk_expand.v
kn_loc_walk_bank.v
kn_loc_walk_sample.v
kn_loc_walk.v
kn_cluster_req.v
kn_cluster_fill.v
kn_cluster.v
kn_loc_contig_level.v
kn_loc_contig.v
kn_count_sum.v
kn_top.v
