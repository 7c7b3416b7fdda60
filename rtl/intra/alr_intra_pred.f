alr_intra_pred_pkg.sv
alr_intra_pred_prep.sv
alr_intra_pred_gen.sv
alr_intra_pred.sv
