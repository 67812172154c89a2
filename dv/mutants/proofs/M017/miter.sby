[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang alt_me_pkg.sv alt_fifo.sv alt_me_ctu_maps.sv alt_me_ctu_ctrl.sv mutant.sv miter.sv --top miter
prep -top miter

[files]
../../../../rtl/alt_me_pkg.sv
../../../../rtl/common/alt_fifo.sv
../../../../rtl/alt_me_ctu_maps.sv
../../../../rtl/alt_me_ctu_ctrl.sv
mutant.sv
miter.sv
