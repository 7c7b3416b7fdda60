alr_mrg.sv
