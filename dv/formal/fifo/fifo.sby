[tasks]
entries1
entries3
entries4
entries16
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
entries1: read_slang -G DEPTH=1 --top alt_fifo_formal alt_fifo.sv alt_fifo_formal.sv
entries3: read_slang -G DEPTH=3 --top alt_fifo_formal alt_fifo.sv alt_fifo_formal.sv
entries4: read_slang -G DEPTH=4 --top alt_fifo_formal alt_fifo.sv alt_fifo_formal.sv
entries16: read_slang -G DEPTH=16 --top alt_fifo_formal alt_fifo.sv alt_fifo_formal.sv
cover: read_slang -G DEPTH=4 --top alt_fifo_formal alt_fifo.sv alt_fifo_formal.sv
prep -top alt_fifo_formal

[files]
../../../rtl/common/alt_fifo.sv
alt_fifo_formal.sv
