[gold]
read_slang gdv_pkg.sv gdv_rr_arb.sv gdv_drr.sv --top gdv_drr
prep -top gdv_drr

[gate]
read_slang gdv_pkg.sv gdv_rr_arb.sv gdv_drr_mutant.sv --top gdv_drr
prep -top gdv_drr

[strategy sby]
use sby
depth 5
engine smtbmc yices
