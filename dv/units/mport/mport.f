-F ../../../rtl/lib/lib.f
-F ../../../rtl/chk/lib_chk.f
+incdir+../../../rtl
../../../rtl/kn_mport.v
../../../rtl/chk/kn_mport_chk.sv
../../../rtl/chk/kn_mport_props.sv
tb_mport.sv
