[options]
mode bmc
depth 13

[engines]
abc bmc3

[script]
read_slang -I . --top kn_occ_formal kn_fifo.v kn_skid.v kn_rr_arb.v kn_ram_1rw.v kn_ram_1r1w.v kn_occ_update.v kn_occ_lane.v kn_occ_step.v kn_occ_lf.v kn_occ.v kn_occ_formal.sv
prep
memory_map
opt -fast
flatten
techmap
opt -fast
setundef -undriven -anyseq

[files]
../../rtl/kn_defs.vh
../../rtl/lib/kn_fifo.v
../../rtl/lib/kn_skid.v
../../rtl/lib/kn_rr_arb.v
../../rtl/lib/kn_ram_1rw.v
../../rtl/lib/kn_ram_1r1w.v
../../rtl/kn_occ_update.v
../../rtl/kn_occ_lane.v
../../rtl/kn_occ_step.v
../../rtl/kn_occ_lf.v
../../rtl/kn_occ.v
kn_occ_formal.sv
