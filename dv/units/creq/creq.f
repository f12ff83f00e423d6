-F ../../../rtl/lib/lib.f
-F ../../../rtl/chk/lib_chk.f
+incdir+../../../rtl
../../../rtl/kn_cluster_req.v
../../../rtl/chk/kn_cluster_req_chk.sv
../../../rtl/chk/kn_cluster_req_props.sv
tb_creq.sv
