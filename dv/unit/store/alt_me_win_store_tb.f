rtl/alt_me_pkg.sv
rtl/common/alt_ram_pkg.sv
rtl/common/alt_ram_1r1w.sv
rtl/alt_me_win_store.sv
dv/sva/alt_common_binds.sv
dv/sva/alt_ram_1r1w_sva.sv
dv/sva/alt_me_store_sva.sv
dv/unit/store/alt_me_win_store_tb.sv
