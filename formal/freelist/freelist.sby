[tasks]
integer_prove integer prove
fp_prove fp prove
integer_cover integer cover
fp_cover fp cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 20
multiclock on

[engines]
smtbmc bitwuzla

[script]
integer: read_slang -G SLOTS=12 -G INITIAL=8 -G FIRST=4 -G WIDTH=4 -G LOWEST=1 -G MAPPED=0 --top dgf_rename_freelist_formal dgf_clock_gate.sv dgf_rename_freelist.sv dgf_rename_freelist_formal.sv
fp: read_slang -G SLOTS=8 -G INITIAL=8 -G FIRST=4 -G WIDTH=4 -G LOWEST=0 -G MAPPED=4 --top dgf_rename_freelist_formal dgf_clock_gate.sv dgf_rename_freelist.sv dgf_rename_freelist_formal.sv
prep -top dgf_rename_freelist_formal

[files]
rtl/common/dgf_clock_gate.sv
rtl/rename/dgf_rename_freelist.sv
formal/freelist/dgf_rename_freelist_formal.sv
