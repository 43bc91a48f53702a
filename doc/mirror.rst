Glendive-NTB mirroring engine specification
===========================================

The synchronous mirroring engine, ``gdv_mirror``, sits on the memory path between the bridge's memory master and the
appliance fabric. It passes every read and write to the fabric, and also copies every persistent write to a partner
appliance through the mirror link. The bridge receives the B of a mirrored write only after the fabric and the partner
have both protected it, so a successful flush record tells the host that its writes are durable in both appliances.
Firmware turns mirroring on and off, resumes it after a break and reads its state through an APB4 slave of its own.

The engine changes nothing inside the bridge or the drain sequencer. Its bridge-side port is the bridge's memory port
of the interface specification (section "Memory master"), its fabric-side port has the same signals and meaning, and
its link port is an AXI4 write master with 64-bit addresses.

Clock and reset
---------------

The engine runs on the bridge's clock, ``clk``, and is reset by the same ``rst_n`` as the bridge, the drain sequencer,
the fabric and the link controller. The release of ``rst_n`` is synchronized over two clock edges. While the engine is
in reset every VALID and READY output, ``apb_pready`` and ``mirror_irq`` are low, so no port accepts a transfer. Every
READY output is driven from a flop and is low until the third rising edge of ``clk`` after ``rst_n`` rises, and
``mem_bready``, ``mem_rready`` and ``link_bready`` rise at that edge and are then held high until the next reset. After
a reset the state is OFF, every register holds its reset value and every ring, table and queue is empty. A transfer
presented in the first cycle after ``rst_n`` rises waits for its READY and then completes normally. A reset of the
engine alone is not a case, because the reset is shared.

Ports
-----

The ports are listed in the interface specification, section "Mirroring engine". The link controller keeps the order
of bursts with one ID, returns B for a burst only once the partner has protected it, and answers every burst it
accepted with exactly one B, SLVERR for a burst cut off by a link-down. It always makes progress on AW and W. Only a
controller that hangs withholds B, and the timeout covers that case. ``mirror_link_up`` is a level from the link
controller, synchronous to ``clk``.

Reads
-----

Reads pass unchanged. AR goes through a register slice to the fabric and R through a register slice back, each at one
transfer per cycle and adding at most 2 cycles. The R slice has no room to wait, so ``bmem_rready`` must be high
whenever ``bmem_rvalid`` is, as the bridge holds it high out of reset. Reads are not ordered against writes inside the engine, as the bridge
never issues a read to lines with a write of its host still waiting for B.

Writes
------

Every write takes the same path. Its AW passes the two-stage overlap check, and in the cycle in which it leaves the
check its treatment is fixed by its AWUSER bit and by the state in that cycle.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Treatment
     - Condition when the AW leaves the check
     - Handling
   * - Plain
     - Non-persistent, or state OFF
     - To the fabric only. The B to the bridge is the fabric's B.
   * - Mirrored
     - Persistent and state SYNC
     - To the fabric and to the link. The B waits for both.
   * - Broken
     - Persistent and state BROKEN
     - To the fabric only. The B to the bridge is SLVERR.

The state that counts is the one after any break in the same cycle, so a write that leaves the check in the cycle of a
break is broken. The cycle in which a write leaves the check is the cycle before its AW is first offered on the fabric
port (``mem_awvalid`` rises in the next cycle). A write keeps its treatment to the end, whatever EN, RESUME or a
break does later.

A mirrored write's AW is offered on the link with ``awaddr`` formed from MIRROR_BASE as bits 63:52 and the fabric
address as bits 51:0, ``awuser`` 1, and the same ID, length, size and burst as on the fabric. Every W beat of a
mirrored write goes to both sides with the same data and strobes. On each side the AWs appear in the order in which
the writes left the check, and W beats follow in the same order. A W beat is offered on a side only after its burst's
AW has been offered there, so W beats that the bridge presents before their AW has left the check wait at
``bmem_wready``. No burst or beat is dropped on either side once it has left the check.

The link side has a W buffer of 16 beats, so the link can fall behind the fabric for a while without stopping the
bridge. When the buffer is full, ``bmem_wready`` stays low on the next beat of a mirrored write until the buffer has
room. The engine passes at most one AW and one W beat per cycle to each side, and with mirroring off or the link
keeping up it adds no W cycles to the bridge's stream.

Overlap check
~~~~~~~~~~~~~

The fabric and the link each keep the order of one ID only. Two writes of different IDs to the same address could
then be applied in one order locally and in the other at the partner, and the copies would differ for good. A write
that would be mirrored is therefore held in the check while a persistent write of another ID to the same 256-byte
block is outstanding. A persistent write is outstanding from the cycle it leaves the check until its B to the
bridge has been handshaken, whatever its treatment. A bridge burst never crosses a 256-byte block, so the block is
address bits 51:8.

The check keeps an exact table of 256 entries, one for each write the bridge can have outstanding, holding the block
and the ID of every outstanding persistent write. Stage 1 compares the AW's block with every valid entry of another
ID, and with the AW in stage 2 when that one leaves in the same cycle, is persistent and has another ID. Stage 2
reduces the matches and decides. It holds a write that would be mirrored while a match remains, and writes the table
entry of a persistent write as it leaves. An entry freed in the cycle of the stage 1 compare still counts for it, and
stage 2 drops the match from the cycle after the entry is freed. A write is never held by writes of its own ID, and a
write that would not be mirrored is never held by an overlap.

Stage 2 also waits while the table is full (persistent writes only), while the completion ring of the write's ID is
full, while the fabric AW register or the link AW queue cannot take it, and while 8 writes that have left the check
still wait for the bridge's W beats. A held write blocks every AW behind it, so hosts that write one block at the same
time slow all hosts for a link round trip. This is a limit of the engine. MIRROR_HELD counts the cycles in which stage 2
holds a write on an overlap. An AW accepted from the bridge in cycle t is in stage 1 in cycle t+1 and leaves stage 2 in
cycle t+2 at the earliest, so the engine adds to an AW that is not held at most 3 cycles while fewer than 8 writes wait
for W beats.

Completion
~~~~~~~~~~

Each write that leaves the check takes the next slot of its ID's completion ring. There is one ring of 128 slots for
each of the four IDs (the host number in bits 1:0 of AWID), the bridge's limit of writes per host. The fabric B of an
ID fills the oldest slot of that ID still waiting for a fabric B. A link B of an ID fills the oldest mirrored slot of
that ID still waiting for a link B, unless the ID owes link Bs (see `Break`_). A slot is complete once its fabric B
is in and, for a mirrored write, its link B is in or its link copy has failed.

The oldest slot of each ring goes to the bridge as B once it is complete, so each ID's Bs keep the order in which
its writes left the check. The heads of the four rings share the bridge's B channel round robin. ``mem_bready`` and
``link_bready`` are held high, so the wait of one ID never delays the B of another. A fabric or link B handshaken in
cycle t can complete its slot in cycle t+1, and the engine adds at most 3 cycles to the later of a write's two Bs when
the bridge's B channel is free.

.. list-table:: B response to the bridge
   :header-rows: 1
   :widths: 15 20 20 45

   * - Treatment
     - Fabric B
     - Link copy
     - B to the bridge
   * - Any
     - SLVERR or DECERR
     - Any
     - The fabric's response
   * - Plain
     - OKAY
     - None
     - OKAY
   * - Mirrored
     - OKAY
     - OKAY
     - OKAY
   * - Mirrored
     - OKAY
     - Not OKAY, or failed
     - SLVERR
   * - Broken
     - OKAY
     - None
     - SLVERR

An error on a persistent write sets its group's GRP_ERR in the bridge, so no host is told that a write is durable in
both appliances when it is not. EXOKAY from either side counts as not OKAY, and a fabric EXOKAY is answered SLVERR.

MIRROR_MISSED counts, when its B goes to the bridge, every write whose two copies may differ: a broken write, and a
mirrored write whose link copy failed or was not OKAY or whose fabric B was an error with an OKAY link copy. It
saturates at 0xFFFFFFFF.

States
------

.. list-table::
   :header-rows: 1
   :widths: 12 8 40 40

   * - State
     - Code
     - Entered by
     - Persistent writes leaving the check
   * - OFF
     - 0
     - Reset, or a write of MIRROR_CTRL with EN 0
     - Plain
   * - SYNC
     - 1
     - A write of EN 1 in OFF, or of RESUME in BROKEN, while the link is up and no link burst is outstanding
     - Mirrored
   * - BROKEN
     - 2
     - A break in SYNC
     - Broken

A link burst, owed or not, is outstanding from the cycle its mirrored write leaves the check to the cycle its link B is
handshaken, both included, so an EN 1 or RESUME written in that last cycle gets PSLVERR. The link counts as up in cycle
c when ``mirror_link_up`` was high in cycle c-1. An APB write that completes in cycle c changes the state from cycle
c+1. The entry rule for SYNC means that no copy of an earlier write can still reach the partner after firmware has
resynchronized the copies, so a later write of another ID cannot pass it there.

A write of MIRROR_CTRL with EN 0 enters OFF in every state, also in the cycle of a break. A write with EN 1 in SYNC or
BROKEN has no effect. Writes still outstanding keep their treatment and complete as described above. A write that was
broken is answered SLVERR even if its fabric B arrives in SYNC.

Break
~~~~~

A break happens in cycle c if the state is SYNC in c and one of these holds:

* a link B matched in cycle c is not OKAY (LINK_ERR),
* the timeout of some ID expires in cycle c (TIMEOUT),
* the link is down in cycle c, that is ``mirror_link_up`` was low in cycle c-1 (LINK_DOWN).

A link B handshaken in cycle t is matched in cycle t+1. The state is BROKEN from cycle c+1 and the cause bits of
every cause that holds in c are set in MIRROR_STATUS.

A link B matched in the break cycle completes its slot first. Then every mirrored write of every ID still waiting for
its link B is failed, including the write that leaves the check in cycle c, which is broken and not mirrored. Each
failed write completes with SLVERR once its fabric B is in. The link B that each failed write still owes is counted in
its ID's owed count. When a link B of an ID arrives while that ID owes one, it is dropped and the owed count falls by
one. Because the link keeps the order of each ID, the dropped Bs are exactly the owed ones. A link B leaves the
outstanding count at the end of its handshake cycle and the owed count at the end of its match cycle, so an ID's owed
count never exceeds its outstanding link bursts plus the link B handshaken in the cycle before.

Timeout
~~~~~~~

MIRROR_TIMEOUT bounds the wait for a link B in every state. Let cycle e be the cycle in which a mirrored write left
the check. If the write is the oldest of its ID still waiting for its link B and that B was not matched before cycle
e + MIRROR_TIMEOUT + 1, the ID's timeout expires in that cycle. A link B matched in the expiry cycle still completes
its write. The timeout then fails every mirrored write of that ID still waiting, as a break does for all IDs, and they
become owed. In SYNC the expiry is also a break. In OFF and BROKEN the state stays as it is and MIRROR_STATUS
records STALE_TIMEOUT. A hung link therefore never holds a host's B for longer than MIRROR_TIMEOUT plus the fabric's
latency, whatever firmware has done to EN.

Registers
---------

The APB slave follows the conventions of the drain sequencer's register file (drain sequencer specification, section
"Registers"). A write completes in its first access cycle and a read in its second, with PREADY low in between. A read
returns the register as it is in its first access cycle. A write must set all four bits of ``apb_pstrb``. An address
that is not 4-byte aligned or names no register, and a write with other strobes, get PSLVERR and have no effect. A
write to a read-only register is ignored without error, and a write-only register reads as 0. Bits not listed read 0
and ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 12 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - MIRROR_ID
     - RO
     - 0x47444D01
     - Block identifier
   * - 0x04
     - MIRROR_CTRL
     - RW
     - 0
     - [0] EN. Reads 1 in SYNC and BROKEN.
   * - 0x08
     - MIRROR_CMD
     - WO
     - 
     - [0] RESUME
   * - 0x0C
     - MIRROR_STATUS
     - W1C
     - 0
     - [0] LINK_ERR, [1] TIMEOUT, [2] LINK_DOWN (break causes), [3] STALE_TIMEOUT, [4] MISSED
   * - 0x10
     - MIRROR_IRQ_EN
     - RW
     - 0
     - Enables of the MIRROR_STATUS bits, same positions
   * - 0x14
     - MIRROR_STATE
     - RO
     - 0
     - [1:0] STATE, [2] LINK_UP, [13:4] outstanding link bursts of all IDs, [25:16] owed link Bs of all IDs
   * - 0x18
     - MIRROR_BASE
     - RW
     - 0
     - [11:0] partner address bits 63:52
   * - 0x1C
     - MIRROR_TIMEOUT
     - RW
     - 0x100000
     - [23:0] link B limit in cycles
   * - 0x20
     - MIRROR_MISSED
     - RO
     - 0
     - Writes whose copies may differ, saturating
   * - 0x24
     - MIRROR_HELD
     - RO
     - 0
     - Cycles with an AW held on an overlap, saturating

MIRROR_STATE shows the values at the end of the previous cycle. MIRROR_BASE and MIRROR_TIMEOUT are the configuration.
A write to one of them gets PSLVERR and has no effect unless the state is OFF and no link burst is outstanding.

A write of MIRROR_CTRL with EN 1 in OFF gets PSLVERR and has no effect unless the link is up and no link burst is
outstanding. A write of MIRROR_CMD with RESUME set gets PSLVERR and has no effect unless the state is BROKEN, the link
is up and no link burst is outstanding. The conditions are those of the write's access cycle, so a RESUME in the cycle
of a break is refused, because the state is still SYNC. A MIRROR_CMD write without RESUME has no effect.

An event sets its MIRROR_STATUS bit at the end of the cycle in which it occurs, and wins over a W1C of the same bit in
that cycle. LINK_ERR, TIMEOUT and LINK_DOWN occur in the break cycle, STALE_TIMEOUT in the expiry cycle of a timeout
outside SYNC, and MISSED when MIRROR_MISSED counts. ``mirror_irq`` is high in the cycle after a MIRROR_STATUS bit and
its enable are both set, and low in the cycle after none is.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Link B of the oldest waiting write matched in a break cycle
     - The write completes with the link B's response. Only the writes still waiting after it are failed and owed.
   * - Link B matched in the expiry cycle of its own write's timeout
     - As above. The timeout still happens and fails the younger waiting writes of the ID.
   * - AW leaving the check in a break cycle
     - Broken, answered SLVERR, never mirrored.
   * - EN 0 written in a break cycle
     - The state becomes OFF. The break still fails the waiting writes and sets its cause bits.
   * - RESUME or EN 1 written in a break cycle
     - RESUME is refused with PSLVERR because the state is still SYNC. EN 1 has no effect.
   * - Table entry freed in the stage 1 compare cycle
     - The entry counts as valid for that compare. Stage 2 releases the hold from the next cycle.
   * - AWs of two IDs to one block in consecutive cycles
     - The second is compared with the first in stage 2, and is held if it would be mirrored and the first is
       persistent.
   * - AW held while the state leaves SYNC
     - The write is no longer held, leaves as broken or plain and its later writes follow.
   * - Persistent write outstanding unmirrored when SYNC is entered
     - A mirrored write of another ID to its block is held until its B has gone to the bridge.
   * - Fabric B and link B of one write in the same cycle
     - Both fill the slot. The order of the two Bs of one write is free.
   * - Link B of an ID that owes Bs
     - Dropped, the owed count falls by one, whatever the response.
   * - Event and W1C of the same MIRROR_STATUS bit in one cycle
     - The bit stays set.
   * - Two IDs' ring heads complete in one cycle
     - Round robin among IDs. The order between IDs is free.

Errors and special cases
------------------------

A fabric error on a mirrored write with an OKAY link copy leaves the copies different. The bridge receives the
fabric's error and MIRROR_MISSED counts it. A link error is answered SLVERR to the bridge and breaks the mirror in
SYNC. Outside SYNC, a link error or a timeout fails only the writes involved and the state stays.

When ``mirror_link_up`` falls, the link controller answers the bursts it had accepted with SLVERR. In SYNC the engine
breaks in the next cycle and the writes waiting for link B are failed. Link bursts already queued in the engine are
still sent, and their Bs are dropped as owed.

A host link-down in the bridge changes nothing in the engine, which sees only memory writes. A drain needs no
engine action: the bridge acknowledges a quiesce only after every write has its B from the engine, so a quiesce
covers mirrored writes. Firmware must set MIRROR_TIMEOUT below the drain sequencer's DRAIN_LIMIT, so that a hung link
fails the waiting writes with SLVERR, and the drain log shows their groups with an error pending, before the drain
times out. The drain log goes to the fabric on the sequencer's own port and is not mirrored.

The bridge's AWID of a memory write is its host number, 0 to 3, and other values are not allowed. The engine uses bits
1:0 of AWID as the ID of its rings and table. The link controller must return each B with the AWID of its burst. A link
B of an ID with no outstanding link burst is a protocol error of the controller and is dropped.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Value
   * - Added AW latency, not held
     - At most 3 cycles while fewer than 8 writes wait for W beats
   * - Added W latency
     - At most 2 cycles
   * - Added B latency, after the later of fabric B and link B
     - At most 3 cycles
   * - Added AR and R latency
     - At most 2 cycles each
   * - Overlap table
     - 256 entries of block, ID and valid bit, in flops
   * - Completion rings
     - 128 slots for each of 4 IDs
   * - Link W buffer
     - 16 beats
   * - MIRROR_TIMEOUT range
     - 0 to 0xFFFFFF cycles (31 ms at 533 MHz)

With mirroring off the engine costs the bridge none of its throughput, fairness, isolation or flush-latency targets.
The engine's own targets apply with mirroring on.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Target
     - Condition
     - Required
   * - Mirrored throughput
     - Four hosts write back-to-back 256-byte bursts to disjoint blocks, fabric and partner B after a uniform 300 to
       800 ns
     - Memory W utilization of at least 92% over 200,000 cycles
   * - Mirrored isolation
     - As above, with host 0's link B held 50 us and MIRROR_TIMEOUT above that
     - Hosts 1 to 3 lose at most 5% of their throughput

Link W utilization and MIRROR_HELD are reported beside them.

What the engine promises
------------------------

* No B to the bridge is OKAY for a mirrored write before its fabric B and its link B were both OKAY.
* Each ID's Bs to the bridge come in the order in which its writes left the check, one for each write.
* Each side receives each ID's writes in the order of the bridge's AWs, none lost or duplicated, with the same data.
* After firmware has copied every block written while not in SYNC and entered SYNC, the partner image equals the
  local image over every block whose last write was mirrored with both copies OKAY.
* Every mirrored write is answered within MIRROR_TIMEOUT plus the latency of its fabric B and a few cycles, whatever
  the state.
* Once traffic stops and the link has answered, every ring, table entry, queue and owed count is empty.

Software use
------------

To start mirroring, firmware copies the local contents of every block that may be written to the partner, checks
that MIRROR_STATE shows the link up and nothing outstanding, and sets EN. After a break it reads MIRROR_STATUS for the
cause, waits until MIRROR_STATE shows no outstanding or owed link burst, copies every block written since the break
(MIRROR_MISSED counts the writes), and writes RESUME. Firmware copies a block only once every write to it that left
the overlap check before the copy has been answered to the bridge, because a write still in flight could otherwise
reach the fabric after the copy and leave the partner with older data. A link burst answered SLVERR may or may not
have written the partner, so its block is copied like any other. Hosts whose flushes reported an error during the
break learn of it through GRP_ERR as for any memory error. To stop mirroring firmware clears EN, and outstanding
mirrored writes complete as before.

Protocol models
---------------

Two Murphi models, run by ``make model``, check the engine's rules on small configurations.

The completion model follows two IDs with two writes each to one block through the states, the link controller
(OKAY, SLVERR, a hang and a link-down), the timeout in every state, EN and RESUME with their refusal rules, and
firmware's copy before SYNC. It checks that each ID's Bs come in order, once each, that no mirrored write is answered
OKAY without both copies OKAY, that the owed count equals the failed bursts still in flight and is zero in SYNC, that
the copies are equal after a resume over every block whose last write was mirrored with both copies OKAY, and that
the protocol never deadlocks. The last write to a block is the last to leave the overlap check. Fabric errors,
registers, counters and cycle timing are left out, so a write that leaves in a break cycle is modelled as leaving just
after the break.

The overlap model steps the overlap check cycle by cycle with two IDs, two blocks, a table of three entries and rings
of two slots. It checks that no write leaves mirrored while a persistent write of another ID to its block is
outstanding, that no write is held without a true overlap except for an entry freed in its stage 1 cycle, that table
entries are neither lost nor given twice, and that the pipeline never deadlocks. W, the fork's queues and MIRROR_HELD
are left out, and SYNC may be entered in any cycle, which covers the refusal rules.
