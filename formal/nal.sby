[tasks]
startcode
reach

[options]
startcode: mode prove
reach: mode cover
reach: depth 30

[engines]
startcode: abc pdr
reach: smtbmc yices

[script]
read_slang -D SYNTHESIS -I common alr_pkg.sv alr_cabac_pkg.sv alr_cabac_nal.sv alr_cabac_nal_sva.sv alr_cabac_nal_fv.sv --top alr_cabac_nal_fv
prep -top alr_cabac_nal_fv
flatten
techmap t:$shiftx
setundef -anyseq

[files]
../rtl/common
../rtl/pkg/alr_pkg.sv
../rtl/cabac/alr_cabac_pkg.sv
../rtl/cabac/alr_cabac_nal.sv
alr_cabac_nal_sva.sv
alr_cabac_nal_fv.sv
