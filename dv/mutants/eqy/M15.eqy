[gold]
read_verilog -lib syn/models/fakeram7_256x32.v
read_slang -D SYNTHESIS rtl/omp_pkg.sv rtl/omp_jm_pkg.sv rtl/omp_lzc.sv rtl/omp_fp32_from_int.sv rtl/omp_fp32_fma.sv rtl/omp_rsqrt_table.sv rtl/omp_fp32_rsqrt.sv rtl/omp_secded_enc.sv rtl/omp_secded_dec.sv rtl/omp_ram_macro.sv rtl/omp_ram_sp.sv rtl/omp_ls_backsub.sv rtl/omp_ls.sv --blackboxed-module omp_fp32_from_int --blackboxed-module omp_fp32_rsqrt --blackboxed-module omp_fp32_fma --blackboxed-module omp_secded_enc --blackboxed-module omp_secded_dec --top omp_ls -G Cfg=omp_pkg::build_cfg(3)
prep -flatten -top omp_ls
memory_map
opt_clean

[gate]
read_verilog -lib syn/models/fakeram7_256x32.v
read_slang -D SYNTHESIS rtl/omp_pkg.sv rtl/omp_jm_pkg.sv rtl/omp_lzc.sv rtl/omp_fp32_from_int.sv rtl/omp_fp32_fma.sv rtl/omp_rsqrt_table.sv rtl/omp_fp32_rsqrt.sv rtl/omp_secded_enc.sv rtl/omp_secded_dec.sv rtl/omp_ram_macro.sv rtl/omp_ram_sp.sv rtl/omp_ls_backsub.sv build/eqy/src/M15/omp_ls.sv --blackboxed-module omp_fp32_from_int --blackboxed-module omp_fp32_rsqrt --blackboxed-module omp_fp32_fma --blackboxed-module omp_secded_enc --blackboxed-module omp_secded_dec --top omp_ls -G Cfg=omp_pkg::build_cfg(3)
prep -flatten -top omp_ls
memory_map
opt_clean

# The kill flag is read only for a solve that leaves the converter pipe, and that solve
# overwrote the flag when it was taken. The pipe and the kill are left unmatched so the
# partitions that read the flag carry this history.
[match omp_ls]
gold-nomatch solve_killed_q
gold-nomatch engine_kill
gold-nomatch u_backsub.kill_i
gold-nomatch u_backsub.start_i
gold-nomatch out_solve
gold-nomatch out_valid
gold-nomatch out_side*
gold-nomatch side_q*
gold-nomatch side_valid_q*

# The converters, the FMAs, the reciprocal square root and the SECDED coders are the same
# source on both sides, so they are read as black boxes and only their inputs are compared.
# This keeps the arithmetic out of every partition.
[partition omp_ls]
# Registers and ports get one partition each. A merge of every name would also take the
# black-box instances, which the partition pass does not survive.
merge *_q \1_q
merge *_o \1_o
merge *_i \1_i

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
