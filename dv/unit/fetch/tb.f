+incdir+../../../rtl/common
-F ../../../rtl/macros_sim.f
../../../rtl/pkg/alr_pkg.sv
../../../rtl/common/alr_rst_sync.sv
../../../rtl/common/alr_fifo.sv
../../../rtl/common/alr_ram_sp.sv
../../../rtl/common/alr_ram_1r1w.sv
../../../rtl/common/alr_ram_macro.sv
-F ../../../rtl/fetch/alr_fetch.f
../../../formal/alr_fetch_ring_sva.sv
tb_fetch.sv
