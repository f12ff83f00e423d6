# M003: the partial buffer of each lane is read for every counted line, not
# only for the lines of two-bucket steps. The read word is used only when the
# line two stages later is the second half of such a step, and then both
# designs read it in the cycle before. We keep the read register and the
# valid and two-bucket flags of that stage unmatched, so that the proof sees
# them as one pipeline. The gate's read enable is the valid flag itself, so
# its name must not tie the two apart either.

[gold]
read_verilog -I gold/rtl gold/rtl/lib/kn_fifo.v gold/rtl/lib/kn_rr_arb.v gold/rtl/lib/kn_skid.v gold/rtl/lib/kn_ram_1rw.v gold/rtl/lib/kn_ram_1rw_tile.v gold/rtl/lib/kn_ram_1r1w.v gold/rtl/lib/kn_ram_1r1w_tile.v gold/rtl/kn_occ_update.v gold/rtl/kn_occ_lane.v gold/rtl/kn_occ_step.v gold/rtl/kn_occ_lf.v gold/rtl/kn_occ.v
prep -top kn_occ
flatten
memory_map
opt_clean

[gate]
read_verilog -I gate/rtl gate/rtl/lib/kn_fifo.v gate/rtl/lib/kn_rr_arb.v gate/rtl/lib/kn_skid.v gate/rtl/lib/kn_ram_1rw.v gate/rtl/lib/kn_ram_1rw_tile.v gate/rtl/lib/kn_ram_1r1w.v gate/rtl/lib/kn_ram_1r1w_tile.v gate/rtl/kn_occ_update.v gate/rtl/kn_occ_lane.v gate/rtl/kn_occ_step.v gate/rtl/kn_occ_lf.v gate/rtl/kn_occ.v
prep -top kn_occ
flatten
memory_map
opt_clean

[match *]
gold-nomatch *u_partial.ren
gate-nomatch *u_partial.ren
gold-nomatch *u_partial.g_array.rdata_reg
gate-nomatch *u_partial.g_array.rdata_reg
gold-nomatch *u_partial.rdata
gate-nomatch *u_partial.rdata
gold-nomatch *u_lane.partial_rdata
gate-nomatch *u_lane.partial_rdata
gold-nomatch *u_lane.other_half
gate-nomatch *u_lane.other_half
gold-nomatch *u_lane.occ_valid_reg
gate-nomatch *u_lane.occ_valid_reg
gold-nomatch *u_lane.occ_two_reg
gate-nomatch *u_lane.occ_two_reg
gold-nomatch *u_lane.second_half
gate-nomatch *u_lane.second_half

[strategy sat]
use sat
depth 5
