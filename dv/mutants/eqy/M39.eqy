[gold]
read_slang -D SYNTHESIS rtl/omp_pkg.sv rtl/omp_orth_slice.sv --top omp_orth_slice
prep -top omp_orth_slice

[gate]
read_slang -D SYNTHESIS rtl/omp_pkg.sv build/eqy/src/M39/omp_orth_slice.sv --top omp_orth_slice
prep -top omp_orth_slice

# Each signal's bits share one partition rather than one partition a bit.
[partition *]
merge * \1

[strategy sat]
use sat
depth 1
