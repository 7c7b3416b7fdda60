alr_lf_pkg.sv
alr_lf_luma.sv
alr_lf_chroma.sv
alr_lf_work.sv
alr_lf_wb.sv
alr_lf.sv
