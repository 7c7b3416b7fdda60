+incdir+../../../rtl/common
../../../rtl/common/alr_rst_sync.sv
-F ../../../rtl/macros_sim.f
../../../rtl/pkg/alr_pkg.sv
../../../rtl/common/alr_ram_1r1w.sv
../../../rtl/common/alr_ram_rf_macro.sv
-F ../../../rtl/intra/alr_intra_rough.f
intra_rough_model_pkg.sv
tb_intra_rough.sv
