// Reservation tests of the occurrence unit (paths relative to this file)
-F ../../../rtl/lib/lib.f
-F ../../../rtl/chk/lib_chk.f
+incdir+../../../rtl
../../../rtl/kn_occ_update.v
../../../rtl/kn_occ_lane.v
../../../rtl/kn_occ_step.v
../../../rtl/kn_occ_lf.v
../../../rtl/kn_occ_pick.v
../../../rtl/kn_occ.v
../../../rtl/chk/kn_occ_chk.sv
../../../rtl/chk/kn_occ_props.sv
tb_rsv_occ.sv
