[tasks]
bmc
smt
cover

[options]
bmc: mode bmc
smt: mode bmc
cover: mode cover
depth 13

[engines]
bmc: abc bmc3
smt: smtbmc yices
cover: smtbmc yices

[script]
read_slang -I . --top kn_ocache_bank_formal kn_fifo.v kn_skid.v kn_ram_1rw.v kn_ram_1r1w.v kn_ocache_chain.v kn_ocache_data.v kn_ocache_mshr.v kn_ocache_bank.v kn_ocache_bank_formal.sv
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
../../rtl/lib/kn_ram_1rw.v
../../rtl/lib/kn_ram_1r1w.v
../../rtl/kn_ocache_chain.v
../../rtl/kn_ocache_data.v
../../rtl/kn_ocache_mshr.v
../../rtl/kn_ocache_bank.v
kn_ocache_bank_formal.sv
