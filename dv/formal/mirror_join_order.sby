[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DGDV_SMALL -DFORMAL -I . rtl/gdv_pkg.sv rtl/gdv_rr_arb.sv rtl/gdv_mirror_pkg.sv rtl/gdv_mirror_ring.sv rtl/gdv_mirror_join.sv gdv_mirror_join_prop.sv gdv_mirror_join_fv.sv --top gdv_mirror_join_fv
prep -top gdv_mirror_join_fv
chformal -assert -remove c:*owed_bound c:*answered

[files]
rtl ../../rtl
gdv_prop_defs.svh
gdv_mirror_join_prop.sv
gdv_mirror_join_fv.sv
