common/alt_reset_sync.sv
common/alt_clock_gate.sv
common/alt_fifo.sv
common/alt_ram_pkg.sv
common/alt_ram_1r1w.sv
