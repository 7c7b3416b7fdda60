alr_tq.sv
