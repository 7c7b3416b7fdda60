alr_fetch.sv
