alr_ctl_pkg.sv
alr_ctl_axil.sv
alr_ctl_credit.sv
alr_ctl_sched.sv
alr_ctl.sv
