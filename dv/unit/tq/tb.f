+incdir+../../../rtl/common
../../../rtl/pkg/alr_pkg.sv
../../../rtl/common/alr_fifo.sv
../../../rtl/common/alr_ram_sp.sv
-F ../../../rtl/tq/alr_tq.f
tq_model.c
tb_tq.sv
