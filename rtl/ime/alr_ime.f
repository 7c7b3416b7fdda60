alr_ime_pkg.sv
alr_ime_sad.sv
alr_ime_best.sv
alr_ime_decide.sv
alr_ime.sv
