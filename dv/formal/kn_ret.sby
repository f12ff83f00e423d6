[tasks]
bmc order
cover order
settled deep
settled_cover deep
epoch unit
epoch_cover unit
reuse reuse_group
reuse_cover reuse_group

[options]
bmc: mode bmc
cover: mode cover
settled: mode bmc
settled_cover: mode cover
epoch: mode bmc
epoch_cover: mode cover
reuse: mode bmc
reuse_cover: mode cover
order: depth 16
deep: depth 20
unit: depth 15
reuse_group: depth 23

[engines]
bmc: abc bmc3
cover: smtbmc yices
settled: abc bmc3
settled_cover: smtbmc yices
epoch: abc bmc3
epoch_cover: smtbmc yices
reuse: abc bmc3
reuse_cover: smtbmc yices

[script]
order: read_slang -I . --top kn_ret_formal kn_fifo.v kn_skid.v kn_rr_arb.v kn_ram_1rw.v kn_ram_1r1w.v kn_ret_out.v kn_ret_cpl.v kn_ret_room.v kn_ret_place.v kn_ret_pos.v kn_ret_loc.v kn_ret_epoch.v kn_ret_report.v kn_ret.v kn_ret_formal.sv
deep: read_slang -I . -G EPOCHS=2 -G MAX_READS=1 -G LATE_COVERS=1 --top kn_ret_formal kn_fifo.v kn_skid.v kn_rr_arb.v kn_ram_1rw.v kn_ram_1r1w.v kn_ret_out.v kn_ret_cpl.v kn_ret_room.v kn_ret_place.v kn_ret_pos.v kn_ret_loc.v kn_ret_epoch.v kn_ret_report.v kn_ret.v kn_ret_formal.sv
unit: read_slang -I . --top kn_ret_epoch_formal kn_fifo.v kn_ram_1r1w.v kn_ret_epoch.v kn_ret_formal.sv
reuse_group: read_slang -I . -G MAX_READS=1 -G MAX_SLOTS=1 -G REUSE=1 --top kn_ret_epoch_formal kn_fifo.v kn_ram_1r1w.v kn_ret_epoch.v kn_ret_formal.sv
prep
memory_map
opt -fast
flatten

[files]
../../rtl/kn_defs.vh
../../rtl/lib/kn_fifo.v
../../rtl/lib/kn_skid.v
../../rtl/lib/kn_rr_arb.v
../../rtl/lib/kn_ram_1rw.v
../../rtl/lib/kn_ram_1r1w.v
../../rtl/kn_ret_out.v
../../rtl/kn_ret_cpl.v
../../rtl/kn_ret_room.v
../../rtl/kn_ret_place.v
../../rtl/kn_ret_pos.v
../../rtl/kn_ret_loc.v
../../rtl/kn_ret_epoch.v
../../rtl/kn_ret_report.v
../../rtl/kn_ret.v
kn_ret_formal.sv
