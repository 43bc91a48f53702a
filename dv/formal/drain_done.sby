[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DGDV_SMALL -DFORMAL -I . rtl/gdv_pkg.sv rtl/gdv_reset_sync.sv rtl/gdv_apb_access.sv -F rtl/drain.f gdv_drain_prop.sv gdv_drain_fv.sv --top gdv_drain_fv
prep -top gdv_drain_fv
chformal -assert -remove c:*request_held c:*warning_starts_drain

[files]
rtl ../../rtl
gdv_prop_defs.svh
gdv_drain_prop.sv
gdv_drain_fv.sv
