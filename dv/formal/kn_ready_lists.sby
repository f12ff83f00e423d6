[tasks]
safety
safety_two_reads
bounds
cover

[options]
safety: mode prove
safety: depth 3
safety_two_reads: mode prove
safety_two_reads: depth 3
bounds: mode bmc
bounds: depth 16
cover: mode cover
cover: depth 16

[engines]
safety: smtbmc yices
safety_two_reads: smtbmc yices
bounds: abc bmc3
cover: smtbmc yices

[script]
safety_two_reads: read_slang -G READS=2 --top kn_ready_lists_formal kn_rr_arb.v kn_ram_1r1w.v kn_ready_lists.v kn_ready_lists_formal.sv
safety: read_slang --top kn_ready_lists_formal kn_rr_arb.v kn_ram_1r1w.v kn_ready_lists.v kn_ready_lists_formal.sv
bounds: read_slang -D KN_PROOF_BOUNDS --top kn_ready_lists_formal kn_rr_arb.v kn_ram_1r1w.v kn_ready_lists.v kn_ready_lists_formal.sv
cover: read_slang -D KN_PROOF_BOUNDS --top kn_ready_lists_formal kn_rr_arb.v kn_ram_1r1w.v kn_ready_lists.v kn_ready_lists_formal.sv
prep
memory_map
opt -fast
flatten

[files]
../../rtl/lib/kn_rr_arb.v
../../rtl/lib/kn_ram_1r1w.v
../../rtl/lib/kn_ready_lists.v
kn_ready_lists_formal.sv
