alr_rc_tables_pkg.sv
alr_rc.sv
