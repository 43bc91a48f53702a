[gold]
read_slang gdv_pkg.sv gdv_ingress_pkg.sv gdv_ingress_lookup.sv --top gdv_ingress_lookup
prep -top gdv_ingress_lookup

[gate]
read_slang gdv_pkg.sv gdv_ingress_pkg.sv gdv_ingress_lookup_mutant.sv --top gdv_ingress_lookup
prep -top gdv_ingress_lookup

[strategy sat]
use sat
depth 5
timeout 30

[strategy sby]
use sby
depth 5
engine smtbmc yices
