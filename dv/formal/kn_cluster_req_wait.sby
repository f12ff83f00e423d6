[tasks]
pick
cover
side

[options]
pick: mode prove
pick: depth 4
cover: mode cover
cover: depth 16
side: mode prove

[engines]
pick: smtbmc yices
cover: smtbmc yices
side: abc pdr

[script]
~side: read_slang -I . --top kn_cluster_req_wait_formal kn_skid.v kn_cluster_req.v kn_cluster_req_wait_formal.sv
side: read_slang -I . -D KN_PROOF_SIDE_WAIT --top kn_cluster_req_wait_formal kn_skid.v kn_cluster_req.v kn_cluster_req_wait_formal.sv
prep
memory_map
opt -fast
flatten

[files]
../../rtl/kn_defs.vh
../../rtl/lib/kn_skid.v
../../rtl/kn_cluster_req.v
kn_cluster_req_wait_formal.sv
