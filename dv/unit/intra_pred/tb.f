+incdir+../../../rtl/common
../../../rtl/common/alr_rst_sync.sv
../../../rtl/pkg/alr_pkg.sv
-F ../../../rtl/intra/alr_intra_pred.f
ipred_model.c
tb_intra_pred.sv
