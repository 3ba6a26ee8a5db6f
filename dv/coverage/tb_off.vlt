`verilator_config

// The testbench is not measured. Leaving it uninstrumented keeps the default build's C++
// small, since the test tasks are large class methods.
coverage_off -file "*dv/tb/*.svh"
coverage_off -file "*dv/tb/omp_tb_top.sv"
coverage_off -file "*dv/tb/omp_tb_pkg.sv"
coverage_off -file "*dv/tb/omp_apb_bfm.sv"
coverage_off -file "*dv/tb/omp_axi_mem.sv"
coverage_off -file "*dv/model/*"
