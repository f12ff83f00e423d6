-F ../../../rtl/lib/lib.f
-F ../../../rtl/chk/lib_chk.f
+incdir+../../../rtl
../../../rtl/kn_ctx_event.v
../../../rtl/kn_ctx_read.v
../../../rtl/kn_ctx_prep.v
../../../rtl/kn_ctx_decide.v
../../../rtl/kn_ctx_payload.v
../../../rtl/kn_ctx_issue.v
../../../rtl/kn_ctx.v
../../../rtl/kn_kmer.v
../../../rtl/chk/kn_ctx_chk.sv
../../../rtl/chk/kn_kmer_chk.sv
tb_ctx.sv
