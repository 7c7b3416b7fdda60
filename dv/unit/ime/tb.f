+incdir+../../../rtl/common
../../../rtl/pkg/alr_pkg.sv
-F ../../../rtl/ime/alr_ime.f
-F ../../../rtl/rc/alr_rc.f
tb_ime.sv
