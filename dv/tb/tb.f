-F ../../rtl/macros_sim.f
-F ../../rtl/alr_venc.f
+incdir+../../rtl/common
alr_tb_pkg.sv
alr_tb_axil_master.sv
alr_tb_axi_mem.sv
alr_tb_axis_sink.sv
alr_tb_source.sv
alr_tb_trace.sv
tb_top.sv
alr_tb_cover.sv
