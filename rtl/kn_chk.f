// Bound checkers of the shipped build (paths relative to this file)
-F chk/lib_chk.f
// Unit checkers and their bind files are listed below this line
chk/kn_host_chk.sv
chk/kn_err_chk.sv
chk/kn_ret_chk.sv
chk/kn_hostret_bind.sv
chk/kn_ret_props.sv
chk/kn_occ_chk.sv
chk/kn_occ_props.sv
chk/kn_occ_lane_props.sv
chk/kn_mport_chk.sv
chk/kn_mport_props.sv
chk/kn_ctx_chk.sv
chk/kn_kmer_chk.sv
chk/kn_dma_chk.sv
chk/kn_rdec_chk.sv
chk/kn_ocache_bank_chk.sv
chk/kn_ocache_chk.sv
chk/kn_ocache_bank_props.sv
chk/kn_loc_walk_chk.sv
chk/kn_loc_walk_bank_props.sv
chk/kn_loc_contig_chk.sv
chk/kn_cluster_req_chk.sv
chk/kn_cluster_req_props.sv
chk/kn_top_chk.sv
chk/kn_fifo_room_chk.sv
