-F ../../../rtl/lib/lib.f
-F ../../../rtl/chk/lib_chk.f
+incdir+../../../rtl
../../../rtl/lib/kn_ready_lists.v
tb_lists.sv
