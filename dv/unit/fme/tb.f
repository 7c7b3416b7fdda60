+incdir+../../../rtl/common
-F ../../../rtl/macros_sim.f
../../../rtl/pkg/alr_pkg.sv
../../../rtl/common/alr_rst_sync.sv
../../../rtl/common/alr_fifo.sv
../../../rtl/common/alr_ram_1r1w.sv
../../../rtl/common/alr_ram_rf_macro.sv
-F ../../../rtl/fme/alr_fme.f
fme_model.c
tb_fme.sv
