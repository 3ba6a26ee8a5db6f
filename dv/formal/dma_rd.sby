[options]
mode bmc
depth 14

[engines]
smtbmc yices

[script]
read_verilog -lib fakeregfile_128x64.v
read_slang -D FORMAL omp_pkg.sv omp_fifo.sv omp_ram_2p.sv omp_secded_enc.sv omp_secded_dec.sv omp_dma_split.sv omp_dma_rd.sv omp_dma_rd_formal.sv --top omp_dma_rd_formal
prep -top omp_dma_rd_formal
async2sync
dffunmap

[files]
../../syn/models/fakeregfile_128x64.v
../../rtl/omp_pkg.sv
../../rtl/omp_fifo.sv
../../rtl/omp_ram_2p.sv
../../rtl/omp_secded_enc.sv
../../rtl/omp_secded_dec.sv
../../rtl/omp_dma_split.sv
../../rtl/omp_dma_rd.sv
omp_dma_rd_formal.sv
