alr_intra_rough_pkg.sv
alr_intra_rough_gather.sv
alr_intra_rough_project.sv
alr_intra_rough_list.sv
alr_intra_rough_engine.sv
alr_intra_rough_decide.sv
alr_intra_rough.sv
