+incdir+../../../rtl/common
-F ../../../rtl/macros_sim.f
../../../rtl/pkg/alr_pkg.sv
../../../rtl/common/alr_rst_sync.sv
../../../rtl/common/alr_fifo.sv
../../../rtl/common/alr_ram_sp.sv
../../../rtl/common/alr_ram_1r1w.sv
../../../rtl/common/alr_ram_macro.sv
../../../rtl/common/alr_ram_rf_macro.sv
-F ../../../rtl/tq/alr_tq.f
tq_model.c
tb_tq.sv
