alr_intra_pred.sv
