# M003: the partial buffer of each lane is read for every counted line, not
# only for the lines of two-bucket steps. The read word is used only when the
# line two stages later is the second half of such a step, and then both
# designs read it in the cycle before. We keep the read register and the
# valid and two-bucket flags of that stage unmatched, so that the proof sees
# them as one pipeline. The gate's read enable is the valid flag itself, so
# its name must not tie the two apart either.
#
# The fault lies in kn_occ_lane, and kn_occ reaches the lane only through its
# ports, so the proof takes the lane alone, with every input free. It runs at
# 8 contexts rather than 512. At 512 the partial buffer maps to 256 words of
# flops, and the piece that holds the join took 3.5 GB and 20 minutes on its
# own. In the lane, the number of contexts sets only the depth of the partial
# buffer, the pending bits and the step tables and the width of their index.
# The read enable, the bypass and the join that the fault touches are the
# same logic at every size.

[gold]
read_verilog -I gold/rtl gold/rtl/lib/kn_ram_1r1w.v gold/rtl/lib/kn_ram_1r1w_tile.v gold/rtl/kn_occ_update.v gold/rtl/kn_occ_lane.v
hierarchy -top kn_occ_lane -chparam CONTEXTS 8
prep -top kn_occ_lane
flatten
memory_map
opt_clean

[gate]
read_verilog -I gate/rtl gate/rtl/lib/kn_ram_1r1w.v gate/rtl/lib/kn_ram_1r1w_tile.v gate/rtl/kn_occ_update.v gate/rtl/kn_occ_lane.v
hierarchy -top kn_occ_lane -chparam CONTEXTS 8
prep -top kn_occ_lane
flatten
memory_map
opt_clean

[match *]
gold-nomatch u_partial.ren
gate-nomatch u_partial.ren
gold-nomatch u_partial.g_array.rdata_reg
gate-nomatch u_partial.g_array.rdata_reg
gold-nomatch u_partial.rdata
gate-nomatch u_partial.rdata
gold-nomatch partial_rdata
gate-nomatch partial_rdata
gold-nomatch other_half
gate-nomatch other_half
gold-nomatch occ_valid_reg
gate-nomatch occ_valid_reg
gold-nomatch occ_two_reg
gate-nomatch occ_two_reg
gold-nomatch second_half
gate-nomatch second_half

[strategy sat]
use sat
depth 5
