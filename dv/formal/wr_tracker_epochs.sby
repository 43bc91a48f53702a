[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DGDV_SMALL -DFORMAL -I . --blackboxed-module gdv_line_table rtl/gdv_pkg.sv rtl/gdv_rr_arb.sv rtl/gdv_ram_1r1w.sv -F rtl/tracker.f gdv_wr_tracker_prop.sv gdv_wr_tracker_fv.sv --top gdv_wr_tracker_fv
cutpoint -blackbox
prep -top gdv_wr_tracker_fv
chformal -assert -remove c:*read_* c:*held_* c:*inv_rd_* c:*idle_free

[files]
rtl ../../rtl
gdv_prop_defs.svh
gdv_wr_tracker_prop.sv
gdv_wr_tracker_fv.sv
