[tasks]
n64
n32
n8
timing
cover

[options]
cover: mode cover
cover: depth 32
~cover: mode prove
~cover: depth 1

[engines]
smtbmc bitwuzla

[script]
n64: read_slang -G N=64 -G Contexts=1 --top alt_me_tz_control_formal alt_me_pkg.sv alt_me_tz_pkg.sv alt_me_tz_rate.sv alt_me_tz_control.sv alt_me_tz_control_formal.sv
n32: read_slang -G N=32 -G Contexts=2 --top alt_me_tz_control_formal alt_me_pkg.sv alt_me_tz_pkg.sv alt_me_tz_rate.sv alt_me_tz_control.sv alt_me_tz_control_formal.sv
n8: read_slang -G N=8 -G Contexts=4 --top alt_me_tz_control_formal alt_me_pkg.sv alt_me_tz_pkg.sv alt_me_tz_rate.sv alt_me_tz_control.sv alt_me_tz_control_formal.sv
timing: read_slang -G N=64 -G Contexts=1 -G Timed=1 -G DecisionDelay=76 -G ReadyWait=2 --top alt_me_tz_control_formal alt_me_pkg.sv alt_me_tz_pkg.sv alt_me_tz_rate.sv alt_me_tz_control.sv alt_me_tz_control_formal.sv
cover: read_slang -G N=64 -G Contexts=1 -G Timed=1 -G DecisionDelay=4 -G ReadyWait=2 -G CapLimit=33 --top alt_me_tz_control_formal alt_me_pkg.sv alt_me_tz_pkg.sv alt_me_tz_rate.sv alt_me_tz_control.sv alt_me_tz_control_formal.sv
prep -top alt_me_tz_control_formal

[files]
../../../rtl/alt_me_pkg.sv
../../../rtl/alt_me_tz_pkg.sv
../../../rtl/alt_me_tz_rate.sv
../../../rtl/alt_me_tz_control.sv
alt_me_tz_control_formal.sv
