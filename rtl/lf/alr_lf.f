alr_lf_pkg.sv
alr_lf_luma.sv
alr_lf_chroma.sv
alr_lf_edge.sv
alr_lf_line.sv
alr_lf_work.sv
alr_lf_window.sv
alr_lf_sao_stat.sv
alr_lf_sao_decide.sv
alr_lf_sao_apply.sv
alr_lf_wb.sv
alr_lf.sv
