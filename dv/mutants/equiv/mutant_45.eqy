[gold]
read_slang gdv_pkg.sv gdv_reset_sync.sv gdv_apb_access.sv gdv_drain_pkg.sv gdv_sync.sv gdv_drain_trigger.sv gdv_drain_seq.sv gdv_drain_log.sv gdv_drain_regs.sv gdv_drain.sv --top gdv_drain
prep -top gdv_drain
flatten

[gate]
read_slang gdv_pkg.sv gdv_reset_sync.sv gdv_apb_access.sv gdv_drain_pkg.sv gdv_sync.sv gdv_drain_trigger.sv gdv_drain_seq_mutant.sv gdv_drain_log.sv gdv_drain_regs.sv gdv_drain.sv --top gdv_drain
prep -top gdv_drain
flatten

# the two event bits that the register unit replaces with the trigger's own drive nothing, so the nets that carry
# them are left unmatched and the registers and outputs are compared
[match gdv_drain]
gold-nomatch seq_regs_event
gate-nomatch seq_regs_event
gold-nomatch u_seq.seq_regs_event
gate-nomatch u_seq.seq_regs_event
gold-nomatch u_regs.seq_regs_event
gate-nomatch u_regs.seq_regs_event

[strategy sat]
use sat
depth 5
timeout 60

[strategy sby]
use sby
depth 5
engine smtbmc yices
