+incdir+../../../rtl/common
../../../rtl/common/alr_rst_sync.sv
-F ../../../rtl/macros_sim.f
../../../rtl/pkg/alr_pkg.sv
../../../rtl/rc/alr_rc_tables_pkg.sv
../../../rtl/common/alr_ram_macro.sv
../../../rtl/common/alr_ram_sp.sv
../../../rtl/common/alr_ram_1r1w.sv
../../../rtl/common/alr_ram_rf_macro.sv
-F ../../../rtl/lf/alr_lf.f
tb_lf.sv
