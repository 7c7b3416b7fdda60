+incdir+../../../rtl/common
../../../rtl/pkg/alr_pkg.sv
../../../rtl/common/alr_rst_sync.sv
../../../rtl/common/alr_fifo.sv
../../../rtl/common/alr_fifo_ram.sv
../../../rtl/common/alr_ram_sp.sv
../../../rtl/common/alr_ram_1r1w.sv
../../../rtl/common/alr_ram_macro.sv
../../../rtl/common/alr_ram_rf_macro.sv
-F ../../../rtl/macros_sim.f
tb_common.sv
