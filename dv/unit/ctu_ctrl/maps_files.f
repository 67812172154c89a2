rtl/alt_me_pkg.sv
rtl/alt_me_ctu_maps.sv
dv/unit/ctu_ctrl/alt_me_ctu_ctrl_tb_pkg.sv
dv/unit/ctu_ctrl/alt_me_ctu_maps_tb.sv
