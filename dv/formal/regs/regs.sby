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
read_slang --top alt_me_regs_formal alt_me_pkg.sv alt_fifo.sv alt_me_regs.sv alt_me_regs_formal.sv
prep -top alt_me_regs_formal
memory_map -rom-only

[files]
../../../rtl/alt_me_pkg.sv
../../../rtl/common/alt_fifo.sv
../../../rtl/alt_me_regs.sv
alt_me_regs_formal.sv
