# M047: slot_low_held_reg resets to 1. Reset also clears slot_valid_reg,
# and every cycle with the slot empty clears the held bits, so the faulted
# value is gone one cycle after reset and both designs hold 0 when a step
# enters the slot. The bit is read only through slot_take_low and
# slot_holds_all, and every use of them needs a step in the slot. We keep
# the bit, slot_valid_reg and slot_holds_all unmatched, so that the pieces
# that read the bit also hold the valid flag with its reset and load logic.
# slot_holds_all is not gated by the valid flag itself, and once it is cut
# its piece would take slot_high_held_reg as a free input and differ.
#
# Induction cannot close those pieces: a state with the slot full and the
# two bits apart can keep the low port closed for any number of cycles
# before the difference shows. PDR works from the initial state, where
# that never happens, and ends with a proof or a trace for every piece.
# The proof runs at the unit's own 512 contexts.
#
# kn_occ holds one kn_occ_pick and reaches it only through its ports, and
# every input of the pick is free here, so the unit is equivalent when
# this module is.

[gold]
read_verilog -I gold/rtl gold/rtl/lib/kn_rr_arb.v gold/rtl/lib/kn_skid.v gold/rtl/kn_occ_pick.v
hierarchy -top kn_occ_pick
prep -top kn_occ_pick
flatten
memory_map
opt_clean

[gate]
read_verilog -I gate/rtl gate/rtl/lib/kn_rr_arb.v gate/rtl/lib/kn_skid.v gate/rtl/kn_occ_pick.v
hierarchy -top kn_occ_pick
prep -top kn_occ_pick
flatten
memory_map
opt_clean

[match *]
gold-nomatch slot_low_held_reg
gate-nomatch slot_low_held_reg
gold-nomatch slot_valid_reg
gate-nomatch slot_valid_reg
gold-nomatch slot_holds_all
gate-nomatch slot_holds_all

[strategy pdr]
use sby
engine abc pdr
