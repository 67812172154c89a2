rtl/alt_me_pkg.sv
rtl/common/alt_fifo.sv
rtl/alt_me_regs.sv
rtl/alt_me_ctu_maps.sv
rtl/alt_me_ctu_ctrl.sv
dv/sva/alt_fifo_sva.sv
dv/sva/alt_common_binds.sv
dv/sva/alt_reset_armed.sv
dv/sva/alt_me_regs_sva.sv
dv/sva/alt_me_ctu_ctrl_sva.sv
dv/unit/ctu_ctrl/alt_me_ctu_ctrl_tb_pkg.sv
dv/unit/ctu_ctrl/alt_me_ctu_ctrl_tb.sv
dv/unit/ctu_ctrl/alt_me_ctu_ctrl_all_engines_tb.sv
dv/unit/ctu_ctrl/alt_me_ctu_ctrl_one_engine_tb.sv
