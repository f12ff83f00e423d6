# M018: a narrower zero for the reset of fresh_reg, which is zero-extended

[gold]
read_verilog -I gold/rtl gold/rtl/lib/kn_fifo.v gold/rtl/lib/kn_skid.v gold/rtl/lib/kn_rr_arb.v gold/rtl/lib/kn_ram_1r1w.v gold/rtl/lib/kn_ram_1rw.v gold/rtl/kn_ctx_event.v gold/rtl/kn_ctx_read.v gold/rtl/kn_ctx_prep.v gold/rtl/kn_ctx_decide.v gold/rtl/kn_ctx_issue.v gold/rtl/kn_ctx.v
prep -top kn_ctx
flatten

[gate]
read_verilog -I gate/rtl gate/rtl/lib/kn_fifo.v gate/rtl/lib/kn_skid.v gate/rtl/lib/kn_rr_arb.v gate/rtl/lib/kn_ram_1r1w.v gate/rtl/lib/kn_ram_1rw.v gate/rtl/kn_ctx_event.v gate/rtl/kn_ctx_read.v gate/rtl/kn_ctx_prep.v gate/rtl/kn_ctx_decide.v gate/rtl/kn_ctx_issue.v gate/rtl/kn_ctx.v
prep -top kn_ctx
flatten

[strategy sat]
use sat
depth 5

# Partitions that hold a RAM
[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
