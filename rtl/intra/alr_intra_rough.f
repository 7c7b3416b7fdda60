alr_intra_rough.sv
