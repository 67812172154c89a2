alt_me_tz_pkg.sv
alt_me_tz_rate.sv
alt_me_tz_sad_tree.sv
alt_me_tz_sad.sv
alt_me_tz_compare.sv
alt_me_tz_control.sv
alt_me_tz_issue.sv
alt_me_tz_engine.sv
