[tasks]
size64
size16
cover

[options]
cover: mode cover
cover: depth 12
~cover: mode prove
~cover: depth 1

[engines]
cover: btor btormc
~cover: smtbmc bitwuzla

[script]
size64: read_slang -G EnginesPresent=8'b10000000 --top alt_me_partition_formal alt_me_pkg.sv alt_fifo.sv alt_ram_pkg.sv alt_ram_1r1w.sv alt_me_part_tables.sv alt_me_partition.sv alt_me_partition_formal.sv
cover: read_slang -G EnginesPresent=8'b10000000 --top alt_me_partition_formal alt_me_pkg.sv alt_fifo.sv alt_ram_pkg.sv alt_ram_1r1w.sv alt_me_part_tables.sv alt_me_partition.sv alt_me_partition_formal.sv
size16: read_slang -G EnginesPresent=8'b00110000 --top alt_me_partition_formal alt_me_pkg.sv alt_fifo.sv alt_ram_pkg.sv alt_ram_1r1w.sv alt_me_part_tables.sv alt_me_partition.sv alt_me_partition_formal.sv
prep -top alt_me_partition_formal

[files]
../../../rtl/alt_me_pkg.sv
../../../rtl/common/alt_fifo.sv
../../../rtl/common/alt_ram_pkg.sv
../../../rtl/common/alt_ram_1r1w.sv
../../../rtl/alt_me_part_tables.sv
../../../rtl/alt_me_partition.sv
alt_me_partition_formal.sv
