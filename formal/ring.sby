[tasks]
evict_a
evict_b
reach_a
reach_b

[options]
evict_a: mode prove
evict_a: depth 2
evict_b: mode prove
evict_b: depth 2
reach_a: mode cover
reach_a: depth 24
reach_b: mode cover
reach_b: depth 24

[engines]
evict_a: smtbmc bitwuzla
evict_b: smtbmc bitwuzla
reach_a: smtbmc yices
reach_b: smtbmc yices

[script]
evict_a: read_slang -D SYNTHESIS -I common -G Slots=6 -G SlotBanks=2 -G MaxSpan=2 -G RingB=0 alr_pkg.sv alr_fetch_pkg.sv alr_fifo.sv alr_ram_sp_fv.sv alr_fetch_ring.sv alr_fetch_ring_sva.sv alr_fetch_ring_fv.sv --top alr_fetch_ring_fv
reach_a: read_slang -D SYNTHESIS -I common -G Slots=10 -G RingB=0 alr_pkg.sv alr_fetch_pkg.sv alr_fifo.sv alr_ram_sp_fv.sv alr_fetch_ring.sv alr_fetch_ring_sva.sv alr_fetch_ring_fv.sv --top alr_fetch_ring_fv
evict_b: read_slang -D SYNTHESIS -I common -G Slots=6 -G SlotBanks=2 -G MaxSpan=2 -G RingB=1 alr_pkg.sv alr_fetch_pkg.sv alr_fifo.sv alr_ram_sp_fv.sv alr_fetch_ring.sv alr_fetch_ring_sva.sv alr_fetch_ring_fv.sv --top alr_fetch_ring_fv
reach_b: read_slang -D SYNTHESIS -I common -G Slots=16 -G RingB=1 alr_pkg.sv alr_fetch_pkg.sv alr_fifo.sv alr_ram_sp_fv.sv alr_fetch_ring.sv alr_fetch_ring_sva.sv alr_fetch_ring_fv.sv --top alr_fetch_ring_fv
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
