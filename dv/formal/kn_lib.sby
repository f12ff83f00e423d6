[tasks]
fifo_flops_3
fifo_flops_4
fifo_ram
fifo_ram_head
skid
arb_3
arb_4

[options]
mode prove

[engines]
abc pdr

[script]
fifo_flops_3: read_slang -G WIDTH=4 -G DEPTH=3 --top kn_fifo_formal kn_fifo.v kn_ram_1r1w.v kn_fifo_formal.sv
fifo_flops_4: read_slang -G WIDTH=4 -G DEPTH=4 --top kn_fifo_formal kn_fifo.v kn_ram_1r1w.v kn_fifo_formal.sv
fifo_ram: read_slang -G WIDTH=1366 -G DEPTH=4 -G CHECKED_BITS=4 --top kn_fifo_formal kn_fifo.v kn_ram_1r1w.v kn_fifo_formal.sv
fifo_ram_head: read_slang -G WIDTH=1366 -G DEPTH=3 -G CHECKED_BITS=4 --top kn_fifo_formal kn_fifo.v kn_ram_1r1w.v kn_fifo_formal.sv
skid: read_slang --top kn_skid_formal kn_skid.v kn_skid_formal.sv
arb_3: read_slang -G N=3 --top kn_rr_arb_formal kn_rr_arb.v kn_rr_arb_formal.sv
arb_4: read_slang -G N=4 --top kn_rr_arb_formal kn_rr_arb.v kn_rr_arb_formal.sv
prep
memory_map
opt -fast

[files]
../../rtl/lib/kn_fifo.v
../../rtl/lib/kn_ram_1r1w.v
../../rtl/lib/kn_skid.v
../../rtl/lib/kn_rr_arb.v
kn_fifo_formal.sv
kn_skid_formal.sv
kn_rr_arb_formal.sv
