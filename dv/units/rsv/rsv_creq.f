-F ../../../rtl/lib/lib.f
-F ../../../rtl/chk/lib_chk.f
+incdir+../../../rtl
../../../rtl/kn_cluster_req.v
../../../rtl/chk/kn_cluster_req_chk.sv
tb_rsv_creq.sv
