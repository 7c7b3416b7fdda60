-F alr_intra_rough.f
-F alr_intra_pred.f
alr_intra.sv
