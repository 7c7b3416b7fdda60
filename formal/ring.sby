[tasks]
evict_a
evict_b
reach

[options]
evict_a: mode prove
evict_a: depth 2
evict_b: mode prove
evict_b: depth 2
reach: mode cover
reach: depth 24

[engines]
evict_a: smtbmc bitwuzla
evict_b: smtbmc bitwuzla
reach: smtbmc yices

[script]
evict_a: read_slang -D SYNTHESIS -I common -G Slots=15 -G RingB=0 alr_pkg.sv alr_fetch_pkg.sv alr_fifo.sv alr_ram_sp_fv.sv alr_fetch_ring.sv alr_fetch_ring_sva.sv alr_fetch_ring_fv.sv --top alr_fetch_ring_fv
reach: read_slang -D SYNTHESIS -I common -G Slots=15 -G RingB=0 alr_pkg.sv alr_fetch_pkg.sv alr_fifo.sv alr_ram_sp_fv.sv alr_fetch_ring.sv alr_fetch_ring_sva.sv alr_fetch_ring_fv.sv --top alr_fetch_ring_fv
evict_b: read_slang -D SYNTHESIS -I common -G Slots=24 -G RingB=1 alr_pkg.sv alr_fetch_pkg.sv alr_fifo.sv alr_ram_sp_fv.sv alr_fetch_ring.sv alr_fetch_ring_sva.sv alr_fetch_ring_fv.sv --top alr_fetch_ring_fv
prep -top alr_fetch_ring_fv
flatten
techmap t:$shiftx
setundef -anyseq

[files]
../rtl/common
../rtl/pkg/alr_pkg.sv
../rtl/common/alr_fifo.sv
../rtl/fetch/alr_fetch_pkg.sv
../rtl/fetch/alr_fetch_ring.sv
alr_ram_sp_fv.sv
alr_fetch_ring_sva.sv
alr_fetch_ring_fv.sv
