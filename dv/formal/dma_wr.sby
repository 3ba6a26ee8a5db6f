[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D FORMAL omp_pkg.sv omp_fifo.sv omp_dma_split.sv omp_dma_wr.sv omp_dma_wr_formal.sv --top omp_dma_wr_formal
prep -top omp_dma_wr_formal
memory_map
opt -fast
async2sync
dffunmap

[files]
../../rtl/omp_pkg.sv
../../rtl/omp_fifo.sv
../../rtl/omp_dma_split.sv
../../rtl/omp_dma_wr.sv
omp_dma_wr_formal.sv
