kn_fifo.v
kn_skid.v
kn_rr_arb.v
kn_ram_1rw.v
kn_ram_1rw_tile.v
kn_ram_1r1w.v
kn_ram_1r1w_tile.v
kn_ready_lists.v
