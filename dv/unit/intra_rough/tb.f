+incdir+../../../rtl/common
../../../rtl/pkg/alr_pkg.sv
-F ../../../rtl/intra/alr_intra_rough.f
tb_intra_rough.sv
