# Units laid out by make pnr, with the parameters, core utilization and clock
# figures of each
#
# PNR_UNITS lists them in the order make pnr runs them. A unit past 40,000
# cells at full size is laid out at a reduced size from the same RTL, so it
# has parameters here.
#
# PNR_INSERTION_WC_<unit> and PNR_INSERTION_BC_<unit> are the routed clock
# arrival in ps at the unit's port reference register (the first flip-flop by
# name, whose clock pin the port delays count from), at each corner. A unit
# laid out alone times its ports from that arrival, so the top-level tree is
# built to deliver the clock there at these figures. A layout whose arrival
# is more than 25 ps off either figure fails, and the figure is then measured
# again (make pnr prints the routed value).

PNR_UNITS := kn_err kn_count_sum kn_kmer kn_mport kn_dma kn_host \
  kn_loc_contig kn_ctx

PNR_PARAMETERS_kn_err :=
PNR_PARAMETERS_kn_count_sum :=
PNR_PARAMETERS_kn_kmer :=
PNR_PARAMETERS_kn_mport :=
PNR_PARAMETERS_kn_dma :=
PNR_PARAMETERS_kn_host :=

# kn_rdec (45k cells) goes whole at full size, which holds its three
# sub-units and the logic that joins them
PNR_UNITS += kn_rdec
PNR_PARAMETERS_kn_rdec :=

# Reduced sizes of about 40k cells or fewer
PNR_PARAMETERS_kn_loc_contig := CONTIGS=1024 DEPTH=8
PNR_PARAMETERS_kn_ctx := CONTEXTS=128 LIST_DEPTH=16

PNR_UTILIZATION_DEFAULT := 45

# Units with thousands of port bits get a larger die, so that their pins lie
# about three to a micron of its edge
PNR_UTILIZATION_kn_mport := 30
PNR_UTILIZATION_kn_dma := 3
PNR_UTILIZATION_kn_host := 1.4
PNR_UTILIZATION_kn_rdec := 8

# kn_occ goes as its four sub-units, each at full size.
# kn_cluster_fill (45k) is laid out at full size inside kn_cluster below.
PNR_UNITS += kn_occ_step kn_occ_lf kn_occ_pick kn_occ_lane kn_cluster_req
PNR_PARAMETERS_kn_occ_step :=
PNR_PARAMETERS_kn_occ_lf :=
PNR_PARAMETERS_kn_occ_pick :=
PNR_PARAMETERS_kn_occ_lane :=
PNR_PARAMETERS_kn_cluster_req :=

# kn_occ_lane holds 44 register-file macros, which with their halos need
# about 20,000 um2 of core
PNR_UTILIZATION_kn_occ_lane := 15

# kn_ocache (99k cells) goes as its bank, which holds the MSHRs and the target
# chains. At full size the bank is just over 40k cells, so it runs at half the
# lines, which keeps the tag and data macros.
PNR_UNITS += kn_ocache_bank
PNR_PARAMETERS_kn_ocache_bank := LINES=512

# kn_loc_walk (56k cells) goes as its sub-units at full size
PNR_UNITS += kn_loc_walk_expand kn_loc_walk_sample kn_loc_walk_bank
PNR_PARAMETERS_kn_loc_walk_expand :=
PNR_PARAMETERS_kn_loc_walk_sample :=
PNR_PARAMETERS_kn_loc_walk_bank :=

# kn_ret (131k cells) goes as its sub-units, each at full size, and whole at
# the netlist test's sizes, where it still has about 68k cells. The wide ones
# get about three pins to a micron of die edge, and kn_ret_place a little less
# room than that.
PNR_UNITS += kn_ret_epoch kn_ret_place kn_ret_cpl kn_ret_out kn_ret_loc kn_ret_pos kn_ret_report
PNR_PARAMETERS_kn_ret_epoch :=
PNR_PARAMETERS_kn_ret_place :=
PNR_PARAMETERS_kn_ret_cpl :=
PNR_PARAMETERS_kn_ret_out :=
PNR_PARAMETERS_kn_ret_loc :=
PNR_PARAMETERS_kn_ret_pos :=
PNR_PARAMETERS_kn_ret_report :=
PNR_UTILIZATION_kn_ret_place := 25
PNR_UTILIZATION_kn_ret_cpl := 11
PNR_UTILIZATION_kn_ret_out := 30
PNR_UTILIZATION_kn_ret_loc := 32
PNR_UNITS += kn_ret
PNR_PARAMETERS_kn_ret := CLUSTERS=1 CONTEXTS=4 EPOCHS=8
PNR_UTILIZATION_kn_ret := 13

# kn_cluster (over 300k cells) at 16 contexts and 64 lines, where it still has
# 273k, because its 512-bit line buffers do not shrink with these sizes.
# WALKS may not exceed CONTEXTS.
PNR_UNITS += kn_cluster
PNR_PARAMETERS_kn_cluster := CONTEXTS=16 LIST_DEPTH=16 LINES=64 MSHRS=8 WALKS=16

# Routed clock arrival at the port reference register, in ps, WC and BC
PNR_INSERTION_WC_kn_err := 73
PNR_INSERTION_BC_kn_err := 40
PNR_INSERTION_WC_kn_count_sum := 68
PNR_INSERTION_BC_kn_count_sum := 36
PNR_INSERTION_WC_kn_kmer := 233
PNR_INSERTION_BC_kn_kmer := 131
PNR_INSERTION_WC_kn_dma := 293
PNR_INSERTION_BC_kn_dma := 175
PNR_INSERTION_WC_kn_host := 371
PNR_INSERTION_BC_kn_host := 224
PNR_INSERTION_WC_kn_ret_place := 400
PNR_INSERTION_BC_kn_ret_place := 222
PNR_INSERTION_WC_kn_rdec := 380
PNR_INSERTION_BC_kn_rdec := 216
PNR_INSERTION_WC_kn_ret_report := 64
PNR_INSERTION_BC_kn_ret_report := 34
PNR_INSERTION_WC_kn_ret_pos := 157
PNR_INSERTION_BC_kn_ret_pos := 88
PNR_INSERTION_WC_kn_ret := 256
PNR_INSERTION_BC_kn_ret := 151
PNR_INSERTION_WC_kn_occ_step := 176
PNR_INSERTION_BC_kn_occ_step := 106
PNR_INSERTION_WC_kn_occ_lf := 189
PNR_INSERTION_BC_kn_occ_lf := 112
PNR_INSERTION_WC_kn_occ_pick := 91
PNR_INSERTION_BC_kn_occ_pick := 50
PNR_INSERTION_WC_kn_cluster_req := 138
PNR_INSERTION_BC_kn_cluster_req := 87
PNR_INSERTION_WC_kn_mport := 199
PNR_INSERTION_BC_kn_mport := 118
PNR_INSERTION_WC_kn_loc_walk_expand := 149
PNR_INSERTION_BC_kn_loc_walk_expand := 86
PNR_INSERTION_WC_kn_ocache_bank := 250
PNR_INSERTION_BC_kn_ocache_bank := 145
PNR_INSERTION_WC_kn_occ_lane := 407
PNR_INSERTION_BC_kn_occ_lane := 227
PNR_INSERTION_WC_kn_ret_loc := 142
PNR_INSERTION_BC_kn_ret_loc := 85
PNR_INSERTION_WC_kn_loc_walk_bank := 318
PNR_INSERTION_BC_kn_loc_walk_bank := 177
PNR_INSERTION_WC_kn_loc_walk_sample := 215
PNR_INSERTION_BC_kn_loc_walk_sample := 130
PNR_INSERTION_WC_kn_cluster := 528
PNR_INSERTION_BC_kn_cluster := 320
PNR_INSERTION_WC_kn_ret_epoch := 161
PNR_INSERTION_BC_kn_ret_epoch := 97
PNR_INSERTION_WC_kn_ret_cpl := 298
PNR_INSERTION_BC_kn_ret_cpl := 166
PNR_INSERTION_WC_kn_ret_out := 196
PNR_INSERTION_BC_kn_ret_out := 116
PNR_INSERTION_WC_kn_ctx := 477
PNR_INSERTION_BC_kn_ctx := 276
PNR_INSERTION_WC_kn_loc_contig := 197
PNR_INSERTION_BC_kn_loc_contig := 118
