[gold]
read_slang gdv_pkg.sv gdv_fifo.sv gdv_outbound_pkg.sv gdv_outbound_port.sv --top gdv_outbound_port
prep -top gdv_outbound_port

[gate]
read_slang gdv_pkg.sv gdv_fifo.sv gdv_outbound_pkg.sv gdv_outbound_port_mutant.sv --top gdv_outbound_port
prep -top gdv_outbound_port

# w_next and w_load are left unmatched, so that the W register is compared rather than its
# inputs, which differ in every cycle that does not load it
[match gdv_outbound_port]
gold-nomatch w_next
gate-nomatch w_next
gold-nomatch w_load
gate-nomatch w_load

[strategy sat]
use sat
depth 5
timeout 30

[strategy sby]
use sby
depth 5
engine smtbmc yices
