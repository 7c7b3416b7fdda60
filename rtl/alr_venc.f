// Shipped build of Alrescha-VENC, paths relative to this file
+incdir+common
pkg/alr_pkg.sv
common/alr_rst_sync.sv
common/alr_fifo.sv
common/alr_ram_sp.sv
common/alr_ram_1r1w.sv
common/alr_ram_macro.sv
ctl/alr_ctl.sv
fetch/alr_fetch.sv
ime/alr_ime.sv
intra/alr_intra.sv
rc/alr_rc.sv
fme/alr_fme.sv
mrg/alr_mrg.sv
tq/alr_tq.sv
md/alr_md.sv
lf/alr_lf.sv
cabac/alr_cabac.sv
top/alr_venc.sv
