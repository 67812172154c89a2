[tasks]
engines1
engines2
cover

[options]
cover: mode cover
cover: depth 48
~cover: mode prove
~cover: depth 1

[engines]
cover: btor btormc
~cover: smtbmc bitwuzla

[script]
engines1: read_slang -G EnginesPresent=8'b00000001 --top alt_me_ctu_ctrl_formal alt_me_pkg.sv alt_fifo.sv alt_me_ctu_maps.sv alt_me_ctu_ctrl.sv alt_me_ctu_ctrl_formal.sv
cover: read_slang -D COVER_SCENARIO -G EnginesPresent=8'b01000001 --top alt_me_ctu_ctrl_formal alt_me_pkg.sv alt_fifo.sv alt_me_ctu_maps.sv alt_me_ctu_ctrl.sv alt_me_ctu_ctrl_formal.sv
engines2: read_slang -G EnginesPresent=8'b01000001 --top alt_me_ctu_ctrl_formal alt_me_pkg.sv alt_fifo.sv alt_me_ctu_maps.sv alt_me_ctu_ctrl.sv alt_me_ctu_ctrl_formal.sv
prep -top alt_me_ctu_ctrl_formal

[files]
../../../rtl/alt_me_pkg.sv
../../../rtl/common/alt_fifo.sv
../../../rtl/alt_me_ctu_maps.sv
../../../rtl/alt_me_ctu_ctrl.sv
alt_me_ctu_ctrl_formal.sv
