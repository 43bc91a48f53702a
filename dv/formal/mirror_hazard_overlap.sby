[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DGDV_SMALL -DFORMAL -I . rtl/gdv_pkg.sv rtl/gdv_mirror_pkg.sv rtl/gdv_mirror_hazard.sv gdv_mirror_hazard_prop.sv gdv_mirror_hazard_fv.sv --top gdv_mirror_hazard_fv
prep -top gdv_mirror_hazard_fv

[files]
rtl ../../rtl
gdv_prop_defs.svh
gdv_mirror_hazard_prop.sv
gdv_mirror_hazard_fv.sv
