[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DGDV_SMALL -DFORMAL -I . -F rtl/gdv.f gdv_top_prop.sv gdv_top_fv.sv --top gdv_top_fv
prep -top gdv_top_fv

[files]
rtl ../../rtl
gdv_prop_defs.svh
gdv_top_prop.sv
gdv_top_fv.sv
