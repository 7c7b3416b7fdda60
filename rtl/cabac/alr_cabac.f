alr_cabac_pkg.sv
alr_cabac_arith.sv
alr_cabac_resid_pkg.sv
alr_cabac_resid_map.sv
alr_cabac_resid_ctx.sv
alr_cabac_resid_rem.sv
alr_cabac_resid.sv
alr_cabac_tu.sv
alr_cabac_bin_pkg.sv
alr_cabac_bin_nbr.sv
alr_cabac_bin_cmd.sv
alr_cabac_bin.sv
alr_cabac_hdr.sv
alr_cabac_nal.sv
alr_cabac_axis.sv
alr_cabac_ring.sv
alr_cabac.sv
