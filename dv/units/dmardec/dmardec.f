+incdir+../../../rtl
-F ../../../rtl/lib/lib.f
-F ../../../rtl/chk/lib_chk.f
../../../rtl/kn_dma.v
../../../rtl/kn_rdec_check.v
../../../rtl/kn_rdec_fetch.v
../../../rtl/kn_rdec_send.v
../../../rtl/kn_rdec.v
../../../rtl/chk/kn_dma_chk.sv
../../../rtl/chk/kn_rdec_chk.sv
tb_dmardec.sv
