+incdir+../../../rtl/common
../../../rtl/common/alr_rst_sync.sv
-F ../../../rtl/macros_sim.f
../../../rtl/pkg/alr_pkg.sv
../../../rtl/common/alr_ram_macro.sv
../../../rtl/common/alr_ram_sp.sv
-F ../../../rtl/ime/alr_ime.f
-F ../../../rtl/rc/alr_rc.f
tb_ime.sv
