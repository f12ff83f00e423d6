# M018: the reset of fresh_reg takes a zero two bits narrower, which the
# assignment widens with zeros to the same all-zero value
read_slang -I rtl --top kn_ctx rtl/lib/kn_fifo.v rtl/lib/kn_skid.v rtl/lib/kn_rr_arb.v rtl/lib/kn_ram_1r1w.v rtl/lib/kn_ram_1rw.v rtl/kn_ctx_event.v rtl/kn_ctx_read.v rtl/kn_ctx_prep.v rtl/kn_ctx_decide.v rtl/kn_ctx_payload.v rtl/kn_ctx_issue.v rtl/kn_ctx.v
hierarchy -check -top kn_ctx
