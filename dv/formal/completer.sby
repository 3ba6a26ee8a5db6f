[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -D FORMAL omp_pkg.sv omp_jm_pkg.sv omp_fifo.sv omp_completer.sv omp_completer_formal.sv --top omp_completer_formal
prep -top omp_completer_formal
async2sync
dffunmap

[files]
../../rtl/omp_pkg.sv
../../rtl/omp_jm_pkg.sv
../../rtl/omp_fifo.sv
../../rtl/omp_completer.sv
omp_completer_formal.sv
