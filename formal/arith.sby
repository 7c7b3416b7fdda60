[tasks]
range
low
run
reach

[options]
range: mode prove
range: depth 4
low: mode prove
low: depth 4
run: mode prove
run: depth 4
reach: mode cover
reach: depth 30

[engines]
range: smtbmc yices
low: smtbmc bitwuzla
run: smtbmc bitwuzla
reach: smtbmc yices

[script]
read_slang -D SYNTHESIS -I common alr_pkg.sv alr_fifo.sv alr_cabac_pkg.sv alr_cabac_arith.sv alr_cabac_arith_sva.sv alr_cabac_arith_fv.sv --top alr_cabac_arith_fv
prep -top alr_cabac_arith_fv
range: chformal -assert -remove alr_cabac_arith_fv/* alr_cabac_arith_fv/*range_norm* alr_cabac_arith_fv/*pend_bound* alr_cabac_arith_fv/*stage_c_shift* alr_cabac_arith_fv/*a_cmd_count* %u %u %u %d
low: chformal -assert -remove alr_cabac_arith_fv/*held_first* alr_cabac_arith_fv/*bit_account* alr_cabac_arith_fv/*bit_supply* alr_cabac_arith_fv/*held_bytes* alr_cabac_arith_fv/*run_bound* alr_cabac_arith_fv/*first_byte* alr_cabac_arith_fv/*carry_has_byte*
range: chformal -assume -remove alr_cabac_arith_fv/*segment_length*
low: chformal -assume -remove alr_cabac_arith_fv/*segment_length*

[files]
../rtl/common
../rtl/pkg/alr_pkg.sv
../rtl/common/alr_fifo.sv
../rtl/cabac/alr_cabac_pkg.sv
../rtl/cabac/alr_cabac_arith.sv
alr_cabac_arith_sva.sv
alr_cabac_arith_fv.sv
