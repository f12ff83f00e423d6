`verilator_config
// Testbench code outside the figures, so that only the RTL and the cover points are instrumented
coverage_off -file "*/dv/units/*"
coverage_off -file "*/tb.sv"
coverage_off -file "*/tb_pkg.sv"
coverage_off -file "*/tb_axil.sv"
coverage_off -file "*/tb_host_mem.sv"
coverage_off -file "*/tb_dram.sv"
coverage_off -file "*/tb_axi_chk.sv"
coverage_off -file "*/tb_probe.sv"
coverage_off -file "*/tb_env.svh"
coverage_off -file "*/tb_tests*.svh"
