[gold]
read_slang -D SYNTHESIS rtl/omp_pkg.sv rtl/omp_jm_pkg.sv rtl/omp_fifo.sv rtl/omp_completer.sv --top omp_completer
prep -flatten -top omp_completer
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS rtl/omp_pkg.sv rtl/omp_jm_pkg.sv rtl/omp_fifo.sv build/eqy/src/M03/omp_completer.sv --top omp_completer
prep -flatten -top omp_completer
memory_map
opt_clean

# The header flag and the beat it selects differ after reset until the first issue, so both
# are kept inside the partitions of the beat store, together with the push that reads them.
[match omp_completer]
gold-nomatch pend_header_q
gold-nomatch pend_valid_q
gold-nomatch beat_push
gold-nomatch beat_in*
gold-nomatch issue
gold-nomatch u_beats.in_*
gold-nomatch u_beats.push

# Each signal's bits share one partition, and one SAT induction step settles most of them, so
# PDR runs only where the reset value of pend_header_q matters.
[partition *]
merge * \1

[strategy sat]
use sat
depth 1

[strategy pdr]
use sby
engine abc pdr
