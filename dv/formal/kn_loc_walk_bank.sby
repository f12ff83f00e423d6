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
read_slang -I . --top kn_loc_walk_bank_formal kn_fifo.v kn_ram_1rw.v kn_ram_1r1w.v kn_loc_walk_bank.v kn_loc_walk_bank_formal.sv
prep
memory_map
opt -fast

[files]
../../rtl/kn_defs.vh
../../rtl/lib/kn_fifo.v
../../rtl/lib/kn_ram_1rw.v
../../rtl/lib/kn_ram_1r1w.v
../../rtl/kn_loc_walk_bank.v
kn_loc_walk_bank_formal.sv
