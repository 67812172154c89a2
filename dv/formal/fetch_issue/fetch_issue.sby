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
read_slang --top alt_me_fetch_issue_formal alt_me_pkg.sv alt_me_fetch_pkg.sv alt_me_fetch_issue.sv alt_me_fetch_issue_formal.sv
prep -top alt_me_fetch_issue_formal

[files]
../../../rtl/alt_me_pkg.sv
../../../rtl/alt_me_fetch_pkg.sv
../../../rtl/alt_me_fetch_issue.sv
alt_me_fetch_issue_formal.sv
