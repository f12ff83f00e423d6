// Result writer, error unit and register file tests
-F ../../../rtl/lib/lib.f
-F ../../../rtl/chk/lib_chk.f
+incdir+../../../rtl
../../../rtl/kn_host.v
../../../rtl/kn_err.v
../../../rtl/kn_ret_out.v
../../../rtl/kn_ret_cpl.v
../../../rtl/kn_ret_room.v
../../../rtl/kn_ret_place.v
../../../rtl/kn_ret_pos.v
../../../rtl/kn_ret_loc.v
../../../rtl/kn_ret_epoch.v
../../../rtl/kn_ret_report.v
../../../rtl/kn_ret.v
../../../rtl/chk/kn_host_chk.sv
../../../rtl/chk/kn_err_chk.sv
../../../rtl/chk/kn_ret_chk.sv
../../../rtl/chk/kn_hostret_bind.sv
../../../rtl/chk/kn_ret_props.sv
tb_host.sv
tb_ret.sv
