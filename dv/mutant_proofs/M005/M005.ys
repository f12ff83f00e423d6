# M005: the zero fill of contig_index_reg grows by 2 * CONTIG_INDEX_W bits,
# and merge16 keeps only the low 16 bits of its argument, which are the same
read_slang -I rtl --top kn_host rtl/lib/kn_fifo.v rtl/lib/kn_skid.v rtl/lib/kn_rr_arb.v rtl/kn_host.v
hierarchy -check -top kn_host
