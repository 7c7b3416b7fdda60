alr_rc.sv
