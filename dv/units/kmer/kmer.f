// 12-mer unit test (paths relative to this file)
-F ../../../rtl/lib/lib.f
-F ../../../rtl/chk/lib_chk.f
+incdir+../../../rtl
../../../rtl/kn_kmer.v
../../../rtl/chk/kn_kmer_chk.sv
tb_kmer.sv
