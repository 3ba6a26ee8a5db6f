[gold]
read_slang -D SYNTHESIS rtl/omp_pkg.sv rtl/omp_jm_pkg.sv rtl/omp_secded_enc.sv rtl/omp_crc32.sv rtl/omp_dict_loader.sv --top omp_dict_loader -G Cfg=omp_pkg::build_cfg(1)
prep -top omp_dict_loader

[gate]
read_slang -D SYNTHESIS rtl/omp_pkg.sv rtl/omp_jm_pkg.sv rtl/omp_secded_enc.sv rtl/omp_crc32.sv build/eqy/src/M31/omp_dict_loader.sv --top omp_dict_loader -G Cfg=omp_pkg::build_cfg(1)
prep -top omp_dict_loader

# Each signal's bits share one partition rather than one partition a bit.
[partition *]
merge * \1

[strategy sat]
use sat
depth 1
