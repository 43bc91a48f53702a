[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DGDV_SMALL -DFORMAL -I . --blackboxed-module gdv_line_table rtl/gdv_pkg.sv rtl/gdv_rr_arb.sv rtl/gdv_ram_1r1w.sv -F rtl/tracker.f gdv_wr_tracker_prop.sv gdv_wr_tracker_fv.sv --top gdv_wr_tracker_fv
cutpoint -blackbox
prep -top gdv_wr_tracker_fv
chformal -assert -remove c:* c:*read_* %d c:*held_* %d c:*inv_rd_* %d c:*inv_stage %d c:*inv_alloc_seq %d c:*retire_seq_count %d c:*inv_order_count %d c:*inv_head_one %d c:*pool_host_count %d c:*inv_pool_flags %d c:*alloc_cap %d

[files]
rtl ../../rtl
gdv_prop_defs.svh
gdv_wr_tracker_prop.sv
gdv_wr_tracker_fv.sv
