-F ../../../rtl/lib/lib.f
-F ../../../rtl/chk/lib_chk.f
+incdir+../../../rtl
../../../rtl/kn_loc_contig_level.v
../../../rtl/kn_loc_contig.v
../../../rtl/chk/kn_loc_contig_chk.sv
tb_contig.sv
