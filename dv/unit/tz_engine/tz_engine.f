rtl/alt_me_pkg.sv
-F rtl/alt_me_tz.f
dv/sva/alt_me_tz_engine_sva.sv
dv/unit/tz_engine/tb.sv
