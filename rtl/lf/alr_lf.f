alr_lf.sv
