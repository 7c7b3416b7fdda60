alr_md.sv
