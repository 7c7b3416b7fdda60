+incdir+../../../rtl/common
../../../rtl/common/alr_rst_sync.sv
../../../rtl/pkg/alr_pkg.sv
-F ../../../rtl/ctl/alr_ctl.f
../../../formal/alr_ctl_sched_sva.sv
tb_ctl.sv
