[options]
mode bmc
depth 28

[engines]
abc bmc3

[script]
read_slang -D FORMAL omp_pkg.sv omp_jm_pkg.sv omp_job_fetch.sv omp_job_handoff.sv omp_ring_fetch.sv omp_ring_fetch_formal.sv --top omp_ring_fetch_formal
prep -top omp_ring_fetch_formal
async2sync
dffunmap

[files]
../../rtl/omp_pkg.sv
../../rtl/omp_jm_pkg.sv
../../rtl/omp_job_fetch.sv
../../rtl/omp_job_handoff.sv
../../rtl/omp_ring_fetch.sv
omp_ring_fetch_formal.sv
