[gold]
read_slang gdv_pkg.sv gdv_rr_arb.sv gdv_mirror_pkg.sv gdv_mirror_ring.sv gdv_mirror_join.sv --top gdv_mirror_join --blackboxed-module gdv_mirror_ring
prep -top gdv_mirror_join
flatten

[gate]
read_slang gdv_pkg.sv gdv_rr_arb.sv gdv_mirror_pkg.sv gdv_mirror_ring.sv gdv_mirror_join_mutant.sv --top gdv_mirror_join --blackboxed-module gdv_mirror_ring
prep -top gdv_mirror_join
flatten

# The rings are the same on both sides, so they are kept as black boxes whose outputs are matched. The default of
# out_d reaches the output register only when no head is granted, which the arbiter never allows while a head is
# done, so out_d, the load and the grant are left unmatched and the output register is compared. The arbiter's mask
# stays matched, so that both sides grant the same head.
[match gdv_mirror_join]
gold-nomatch out_d
gate-nomatch out_d
gold-nomatch load
gate-nomatch load
gold-nomatch grant
gate-nomatch grant
gold-nomatch u_arb.grant*
gate-nomatch u_arb.grant*
gold-nomatch u_arb.req_masked
gate-nomatch u_arb.req_masked
gold-nomatch u_arb.advance
gate-nomatch u_arb.advance

[strategy sat]
use sat
depth 5
timeout 60

[strategy sby]
use sby
depth 5
engine smtbmc yices
