+incdir+../../../rtl/common
../../../rtl/pkg/alr_pkg.sv
../../../rtl/common/alr_rst_sync.sv
../../../rtl/common/alr_fifo.sv
../../../rtl/common/alr_ram_1r1w.sv
-F ../../../rtl/cabac/alr_cabac.f
../../../formal/alr_cabac_arith_sva.sv
../../../formal/alr_cabac_nal_sva.sv
tb_cabac.sv
cabac_model.c
