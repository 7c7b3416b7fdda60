alr_fme_pkg.sv
alr_fme_satd.sv
alr_fme_src.sv
alr_fme_issue.sv
alr_fme_walk.sv
alr_fme_filter.sv
alr_fme_out.sv
alr_fme.sv
