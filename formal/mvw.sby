[tasks]
skip

[options]
skip: mode prove

[engines]
skip: abc pdr

[script]
read_slang -D SYNTHESIS -I common alr_pkg.sv alr_md_pkg.sv alr_md_mvw.sv alr_md_mvw_fv.sv --top alr_md_mvw_fv
prep -top alr_md_mvw_fv
flatten
setundef -anyseq

[files]
../rtl/common
../rtl/pkg/alr_pkg.sv
../rtl/md/alr_md_pkg.sv
../rtl/md/alr_md_mvw.sv
alr_md_mvw_fv.sv
