[tasks]
prove
cover

[options]
cover: mode cover
cover: depth 16
prove: mode prove
prove: depth 1

[engines]
cover: btor btormc
prove: smtbmc bitwuzla

[script]
read_slang --top alt_me_fetch_error_formal alt_me_pkg.sv alt_me_fetch_pkg.sv alt_fifo.sv alt_ram_pkg.sv alt_ram_1r1w.sv alt_me_fetch_unpack.sv alt_me_fetch_write.sv alt_me_fetch_error_formal.sv
prep -top alt_me_fetch_error_formal
memory_map -rom-only

[files]
../../../rtl/alt_me_pkg.sv
../../../rtl/alt_me_fetch_pkg.sv
../../../rtl/common/alt_fifo.sv
../../../rtl/common/alt_ram_pkg.sv
../../../rtl/common/alt_ram_1r1w.sv
../../../rtl/alt_me_fetch_unpack.sv
../../../rtl/alt_me_fetch_write.sv
alt_me_fetch_error_formal.sv
