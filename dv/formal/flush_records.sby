[options]
mode bmc
depth 8

[engines]
smtbmc yices

[script]
read_slang -DGDV_SMALL -DFORMAL -I . rtl/gdv_pkg.sv rtl/gdv_ingress_pkg.sv rtl/gdv_rr_arb.sv -F rtl/flush.f gdv_flush_prop.sv gdv_flush_fv.sv --top gdv_flush_fv
prep -top gdv_flush_fv
chformal -assert -remove c:*head_progress c:*idle_done c:*inv_* c:*inv_record_tags %d

[files]
rtl ../../rtl
gdv_prop_defs.svh
gdv_flush_prop.sv
gdv_flush_fv.sv
