[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang alt_me_pkg.sv alt_me_tz_pkg.sv alt_me_tz_rate.sv alt_me_tz_control.sv mutant.sv miter.sv --top miter
prep -top miter

[files]
../../../../rtl/alt_me_pkg.sv
../../../../rtl/alt_me_tz_pkg.sv
../../../../rtl/alt_me_tz_rate.sv
../../../../rtl/alt_me_tz_control.sv
mutant.sv
miter.sv
