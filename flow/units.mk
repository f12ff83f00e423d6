# Units laid out by make pnr, with the parameters and core utilization of each
#
# PNR_UNITS lists them in the order make pnr runs them. A unit past 40,000
# cells at full size is laid out at a reduced size from the same RTL, so it
# has parameters here.

PNR_UNITS := kn_err kn_count_sum kn_kmer kn_mport kn_dma kn_host \
  kn_rdec_check kn_rdec_send kn_rdec_fetch kn_loc_contig kn_ctx

PNR_PARAMETERS_kn_err :=
PNR_PARAMETERS_kn_count_sum :=
PNR_PARAMETERS_kn_kmer :=
PNR_PARAMETERS_kn_mport :=
PNR_PARAMETERS_kn_dma :=
PNR_PARAMETERS_kn_host :=

# kn_rdec (46k cells) goes as its three sub-units
PNR_PARAMETERS_kn_rdec_check :=
PNR_PARAMETERS_kn_rdec_send :=
PNR_PARAMETERS_kn_rdec_fetch :=

# Reduced sizes of about 40k cells or fewer
PNR_PARAMETERS_kn_loc_contig := CONTIGS=1024 DEPTH=8
PNR_PARAMETERS_kn_ctx := CONTEXTS=128 LIST_DEPTH=16

PNR_UTILIZATION_DEFAULT := 45

# Units with thousands of port bits get a larger die, so that their pins lie
# about three to a micron of its edge
PNR_UTILIZATION_kn_mport := 30
PNR_UTILIZATION_kn_dma := 3
PNR_UTILIZATION_kn_host := 1.4
PNR_UTILIZATION_kn_rdec_check := 1.4

# kn_ret (131k cells) goes as its sub-units, each at full size. The wide ones
# get about three pins to a micron of die edge, and kn_ret_place, which
# still misses hold, a little less room than that.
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
