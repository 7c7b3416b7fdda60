alr_fme.sv
