alr_intra_rough_pkg.sv
alr_intra_rough_engine.sv
alr_intra_rough_decide.sv
alr_intra_rough.sv
