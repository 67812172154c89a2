rtl/alt_me_pkg.sv
rtl/alt_me_fetch_pkg.sv
rtl/common/alt_fifo.sv
rtl/common/alt_ram_pkg.sv
rtl/common/alt_ram_1r1w.sv
rtl/alt_me_fetch_plan.sv
rtl/alt_me_fetch_issue.sv
rtl/alt_me_fetch_unpack.sv
rtl/alt_me_fetch_write.sv
rtl/alt_me_fetch.sv
dv/sva/alt_fifo_sva.sv
dv/sva/alt_common_binds.sv
dv/sva/alt_ram_1r1w_sva.sv
dv/sva/alt_reset_armed.sv
dv/sva/alt_me_fetch_sva.sv
dv/sva/alt_me_fetch_error_sva.sv
dv/unit/fetch/alt_me_fetch_tb.sv
