-F ../../../rtl/lib/lib.f
-F ../../../rtl/chk/lib_chk.f
+incdir+.
fifo_bench.sv
ram_bench.sv
tb_lib_fifo.sv
tb_lib_skid.sv
tb_lib_arb.sv
tb_lib_ram.sv
