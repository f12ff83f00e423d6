// Walk engine unit test (paths relative to this file)
-F ../../../rtl/lib/lib.f
-F ../../../rtl/chk/lib_chk.f
+incdir+../../../rtl
../../../rtl/kn_loc_walk_expand.v
../../../rtl/kn_loc_walk_bank.v
../../../rtl/kn_loc_walk_sample.v
../../../rtl/kn_loc_walk.v
../../../rtl/chk/kn_loc_walk_chk.sv
../../../rtl/chk/kn_loc_walk_bank_props.sv
tb_walk.sv
