[tasks]
bmc
data
cover

[options]
bmc: mode bmc
data: mode bmc
cover: mode cover
bmc: depth 14
data: depth 9
cover: depth 14

[engines]
bmc: abc bmc3
data: abc bmc3
cover: smtbmc yices

[script]
bmc: read_slang -I . --top kn_occ_lane_formal kn_ram_1r1w.v kn_occ_update.v kn_occ_lane.v kn_occ_lane_formal.sv
cover: read_slang -I . --top kn_occ_lane_formal kn_ram_1r1w.v kn_occ_update.v kn_occ_lane.v kn_occ_lane_formal.sv
data: read_slang -I . -G CHECK_DATA=1 --top kn_occ_lane_formal kn_ram_1r1w.v kn_occ_update.v kn_occ_lane.v kn_occ_lane_formal.sv
prep
memory_map
opt -fast
flatten
bmc: techmap
bmc: opt -fast
data: techmap
data: opt -fast
setundef -undriven -anyseq

[files]
../../rtl/kn_defs.vh
../../rtl/lib/kn_ram_1r1w.v
../../rtl/kn_occ_update.v
../../rtl/kn_occ_lane.v
kn_occ_lane_formal.sv
