alr_rc_tables_pkg.sv
alr_rc_activity.sv
alr_rc_scene.sv
alr_rc_guard.sv
alr_rc.sv
