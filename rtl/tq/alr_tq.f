alr_tq_pkg.sv
alr_tq_fpb.sv
alr_tq_ipb.sv
alr_tq_stage.sv
alr_tq_tpose.sv
alr_tq_quant.sv
alr_tq_dequant.sv
alr_tq_stats.sv
alr_tq_tr4.sv
alr_tq_inv.sv
alr_tq.sv
