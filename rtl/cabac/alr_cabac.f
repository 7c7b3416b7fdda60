alr_cabac.sv
