# M030: base_second_reg resets to 1. Every load of a base fetch sets it to 0
# together with base_valid_reg, and it is read only through the grant of a
# loaded fetch. Both registers and the wires built from the first stay
# unmatched, so that the proof sees them together. kn_rdec holds one
# kn_rdec_fetch, so the unit is equivalent when this module is.

[gold]
read_verilog -I gold/rtl gold/rtl/lib/kn_fifo.v gold/rtl/lib/kn_ram_1r1w.v gold/rtl/kn_rdec_fetch.v
prep -top kn_rdec_fetch
memory_map
opt_clean

[gate]
read_verilog -I gate/rtl gate/rtl/lib/kn_fifo.v gate/rtl/lib/kn_ram_1r1w.v gate/rtl/kn_rdec_fetch.v
prep -top kn_rdec_fetch
memory_map
opt_clean

[match *]
gold-nomatch base_second_reg
gate-nomatch base_second_reg
gold-nomatch base_final
gate-nomatch base_final
gold-nomatch base_burst
gate-nomatch base_burst
gold-nomatch base_addr
gate-nomatch base_addr
gold-nomatch base_valid_reg
gate-nomatch base_valid_reg

[strategy sat]
use sat
depth 5
