[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 15

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -I . --top kn_mport_formal kn_fifo.v kn_skid.v kn_rr_arb.v kn_ram_1r1w.v kn_mport.v kn_mport_formal.sv
prep
memory_map
opt -fast

[files]
../../rtl/kn_defs.vh
../../rtl/lib/kn_fifo.v
../../rtl/lib/kn_skid.v
../../rtl/lib/kn_rr_arb.v
../../rtl/lib/kn_ram_1r1w.v
../../rtl/kn_mport.v
kn_mport_formal.sv
