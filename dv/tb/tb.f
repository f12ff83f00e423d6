// Top-level testbench with the shipped build and its checkers
-F ../../rtl/kn_top.f
-F ../../rtl/kn_chk.f
+incdir+../../rtl
+incdir+.
tb_pkg.sv
tb_axil.sv
tb_host_mem.sv
tb_dram.sv
tb_axi_chk.sv
tb.sv
tb_probe.sv
