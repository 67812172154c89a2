rtl/alt_me_pkg.sv
rtl/common/alt_fifo.sv
rtl/common/alt_ram_pkg.sv
rtl/common/alt_ram_1r1w.sv
rtl/alt_me_part_tables.sv
rtl/alt_me_partition.sv
dv/sva/alt_fifo_sva.sv
dv/sva/alt_common_binds.sv
dv/sva/alt_ram_1r1w_sva.sv
dv/sva/alt_reset_armed.sv
dv/sva/alt_me_partition_sva.sv
dv/unit/partition/alt_me_partition_tb.sv
