-F ../../../rtl/lib/lib.f
-F ../../../rtl/chk/lib_chk.f
+incdir+../../../rtl
../../../rtl/kn_ocache_chain.v
../../../rtl/kn_ocache_data.v
../../../rtl/kn_ocache_mshr.v
../../../rtl/kn_ocache_bank.v
../../../rtl/kn_ocache.v
../../../rtl/chk/kn_ocache_bank_chk.sv
../../../rtl/chk/kn_ocache_chk.sv
../../../rtl/chk/kn_ocache_bank_props.sv
tb_ocache.sv
