-F ../../../rtl/macros_sim.f
+incdir+../../../rtl/common
../../../rtl/pkg/alr_pkg.sv
../../../rtl/common/alr_rst_sync.sv
../../../rtl/common/alr_fifo.sv
../../../rtl/common/alr_fifo_ram.sv
../../../rtl/common/alr_ram_sp.sv
../../../rtl/common/alr_ram_macro.sv
../../../rtl/common/alr_ram_1r1w.sv
../../../rtl/common/alr_ram_rf_macro.sv
../../../rtl/fme/alr_fme_pkg.sv
../../../rtl/fme/alr_fme_satd.sv
-F ../../../rtl/mrg/alr_mrg.f
-F ../../../rtl/md/alr_md.f
mrg_check.sv
tb_md.sv
../../tb/alr_tb_md_rules.sv
