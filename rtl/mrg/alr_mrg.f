alr_mrg_pkg.sv
alr_mrg.sv
