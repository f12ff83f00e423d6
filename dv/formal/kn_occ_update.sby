[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 5
cover: mode cover
cover: depth 6

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -I . --top kn_occ_update_formal kn_occ_update.v kn_occ_update_formal.sv
prep

[files]
../../rtl/kn_defs.vh
../../rtl/kn_occ_update.v
kn_occ_update_formal.sv
