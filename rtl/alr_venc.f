+incdir+common
pkg/alr_pkg.sv
common/alr_rst_sync.sv
common/alr_fifo.sv
common/alr_fifo_ram.sv
common/alr_ram_sp.sv
common/alr_ram_1r1w.sv
common/alr_ram_macro.sv
common/alr_ram_rf_macro.sv
-F ctl/alr_ctl.f
-F fetch/alr_fetch.f
-F ime/alr_ime.f
-F intra/alr_intra.f
-F rc/alr_rc.f
-F fme/alr_fme.f
-F mrg/alr_mrg.f
-F tq/alr_tq.f
-F md/alr_md.f
-F lf/alr_lf.f
-F cabac/alr_cabac.f
top/alr_venc.sv
