[tasks]
bounded
reach

[options]
bounded: mode bmc
bounded: depth 24
reach: mode cover
reach: depth 40

[engines]
bounded: smtbmc yices
reach: smtbmc yices

[script]
read_slang -D SYNTHESIS -I common alr_pkg.sv alr_rst_sync.sv alr_ctl_pkg.sv alr_ctl_axil.sv alr_ctl_credit.sv alr_ctl_sched.sv alr_ctl.sv alr_ctl_sched_sva.sv alr_ctl_fv.sv --top alr_ctl_fv
prep -top alr_ctl_fv
flatten
techmap t:$shiftx
setundef -anyseq

[files]
../rtl/common
../rtl/pkg/alr_pkg.sv
../rtl/common/alr_rst_sync.sv
../rtl/ctl/alr_ctl_pkg.sv
../rtl/ctl/alr_ctl_axil.sv
../rtl/ctl/alr_ctl_credit.sv
../rtl/ctl/alr_ctl_sched.sv
../rtl/ctl/alr_ctl.sv
alr_ctl_sched_sva.sv
alr_ctl_fv.sv
