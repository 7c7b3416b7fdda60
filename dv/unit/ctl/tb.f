+incdir+../../../rtl/common
../../../rtl/pkg/alr_pkg.sv
-F ../../../rtl/ctl/alr_ctl.f
tb_ctl.sv
