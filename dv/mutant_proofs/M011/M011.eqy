# M011: an 18-bit operand in a 16-bit counter update, which keeps the low 16 bits

[gold]
read_verilog -I gold/rtl gold/rtl/lib/kn_fifo.v gold/rtl/lib/kn_skid.v gold/rtl/lib/kn_rr_arb.v gold/rtl/lib/kn_ram_1r1w.v gold/rtl/kn_ret_out.v gold/rtl/kn_ret.v
prep -top kn_ret
memory_map

[gate]
read_verilog -I gate/rtl gate/rtl/lib/kn_fifo.v gate/rtl/lib/kn_skid.v gate/rtl/lib/kn_rr_arb.v gate/rtl/lib/kn_ram_1r1w.v gate/rtl/kn_ret_out.v gate/rtl/kn_ret.v
prep -top kn_ret
memory_map

[strategy sat]
use sat
depth 5
