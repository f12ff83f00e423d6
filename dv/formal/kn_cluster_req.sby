[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 16

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -I . --top kn_cluster_req_formal kn_skid.v kn_cluster_req.v kn_cluster_req_formal.sv
prep
memory_map
opt -fast
flatten

[files]
../../rtl/kn_defs.vh
../../rtl/lib/kn_skid.v
../../rtl/kn_cluster_req.v
kn_cluster_req_formal.sv
