[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 13

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -I . --top kn_occ_formal kn_fifo.v kn_skid.v kn_rr_arb.v kn_ready_lists.v kn_ram_1rw.v kn_ram_1r1w.v kn_occ_update.v kn_occ_lane.v kn_occ_step.v kn_occ_lf.v kn_occ_pick.v kn_occ.v kn_occ_formal.sv
prep
memory_map
opt -fast
flatten
bmc: techmap
bmc: opt -fast
setundef -undriven -anyseq

[files]
../../rtl/kn_defs.vh
../../rtl/lib/kn_fifo.v
../../rtl/lib/kn_skid.v
../../rtl/lib/kn_rr_arb.v
../../rtl/lib/kn_ready_lists.v
../../rtl/lib/kn_ram_1rw.v
../../rtl/lib/kn_ram_1r1w.v
../../rtl/kn_occ_update.v
../../rtl/kn_occ_lane.v
../../rtl/kn_occ_step.v
../../rtl/kn_occ_lf.v
../../rtl/kn_occ_pick.v
../../rtl/kn_occ.v
kn_occ_formal.sv
