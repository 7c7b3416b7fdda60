alr_ctl.sv
