# M005: a wider zero fill of CONTIG_INDEX is cut back to the 16-bit merge16 argument

[gold]
read_verilog -I gold/rtl gold/rtl/lib/kn_fifo.v gold/rtl/lib/kn_skid.v gold/rtl/lib/kn_rr_arb.v gold/rtl/kn_host.v
prep -top kn_host
memory_map

[gate]
read_verilog -I gate/rtl gate/rtl/lib/kn_fifo.v gate/rtl/lib/kn_skid.v gate/rtl/lib/kn_rr_arb.v gate/rtl/kn_host.v
prep -top kn_host
memory_map

[strategy sat]
use sat
depth 5
