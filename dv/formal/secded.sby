[options]
mode bmc
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL omp_secded_enc.sv omp_secded_dec.sv omp_secded_formal.sv --top omp_secded_formal
prep -top omp_secded_formal

[files]
../../rtl/omp_secded_enc.sv
../../rtl/omp_secded_dec.sv
omp_secded_formal.sv
