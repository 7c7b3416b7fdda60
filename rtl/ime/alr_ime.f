alr_ime.sv
