[tasks]
order
banks
reach

[options]
order: mode prove
banks: mode prove
reach: mode cover
reach: depth 40

[engines]
order: abc pdr
banks: abc pdr
reach: smtbmc yices

[script]
read_slang -D SYNTHESIS -I common alr_pkg.sv alr_ctl_pkg.sv alr_ctl_sched.sv alr_ctl_sched_sva.sv alr_ctl_sched_fv.sv --top alr_ctl_sched_fv
prep -top alr_ctl_sched_fv
order: chformal -assert -remove alr_ctl_sched_fv/*bank*
banks: chformal -assert -remove alr_ctl_sched_fv/* alr_ctl_sched_fv/*bank* %d

[files]
../rtl/common
../rtl/pkg/alr_pkg.sv
../rtl/ctl/alr_ctl_pkg.sv
../rtl/ctl/alr_ctl_sched.sv
alr_ctl_sched_sva.sv
alr_ctl_sched_fv.sv
