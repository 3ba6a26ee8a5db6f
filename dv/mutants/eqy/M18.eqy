[gold]
read_slang -D SYNTHESIS rtl/omp_pkg.sv rtl/omp_jm_pkg.sv rtl/omp_lzc.sv rtl/omp_fp32_from_int.sv --top omp_fp32_from_int
prep -top omp_fp32_from_int

[gate]
read_slang -D SYNTHESIS rtl/omp_pkg.sv rtl/omp_jm_pkg.sv rtl/omp_lzc.sv build/eqy/src/M18/omp_fp32_from_int.sv --top omp_fp32_from_int
prep -top omp_fp32_from_int

# Stage 2 is left unmatched down to result_d, so the partition sees that the deep-underflow
# branch also clears the round bit. The sticky terms differ on their own.
[match omp_fp32_from_int]
gold-nomatch norm_shift
gold-nomatch exp_base
gold-nomatch normalized
gold-nomatch right_sticky
gold-nomatch mantissa
gold-nomatch round_bit
gold-nomatch sticky_bit
gold-nomatch round_up
gold-nomatch packed_sum
gold-nomatch overflow

[strategy sat]
use sat
depth 1
