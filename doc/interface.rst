Glendive-NTB interface specification
====================================

Glendive-NTB is a non-transparent bridge that joins four PCIe hosts to one storage-class memory fabric. Each host
reaches the appliance memory through its own 16 translation windows and learns, through the flush-completion
protocol, exactly when the writes it has posted are power-fail protected. Firmware programs the bridge over APB and
reaches host memory through 8 outbound windows per host.

Every host port has two AXI4 interfaces, both connected to that host's PCIe controller. The inbound slave carries the
host's reads and writes into the bridge, and the outbound master carries flush records, MSI-X messages and firmware
traffic back to the host. The bridge treats the order of AW handshakes on an inbound slave as PCIe posted order. The
memory side is one AXI4 master into the appliance fabric. The fabric keeps the order of writes with one ID and returns
B for a write marked persistent only once that write is protected.

Architecture
------------

A host request passes a two-stage window lookup in its host's ingress, which translates it, checks its permission and
splits it at 256-byte boundaries into segments of at most four 64-byte memory beats. All hosts meet at the ordering
point. It takes each host's requests in acceptance order, gives every write segment a write tracker, counts it in the
current epoch of its persistence group, and holds a read behind earlier writes of the same host to the same lines. The
line table is hashed, so a read can also wait for earlier writes of its host to other lines. Writes and reads are issued
to memory by a byte-weighted deficit round robin among hosts. Memory B retires the host's oldest write tracker, and the
flush unit completes a flush once every persistent write it covers has retired.

.. list-table:: Sizes
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Value
   * - Hosts
     - 4
   * - Inbound windows per host
     - 16
   * - Persistence groups per host
     - 4
   * - Outbound windows per host
     - 8
   * - Write trackers
     - 256
   * - Read trackers
     - 128
   * - Read order slots per host (RD_SLOTS)
     - 64
   * - Scratchpads
     - 16 of 32 bits, shared by all hosts and APB
   * - MSI-X vectors per host
     - 8
   * - Fault queue
     - 16 records per host

Every size is a parameter of the package ``gdv_pkg``. The design also builds at 2 hosts, 2 groups and 8 write
trackers for formal proofs. This manual gives the full-size values.

Clock and reset
---------------

The block runs on one clock, ``clk``, at 533 MHz, and every port is synchronous to it. The reset ``rst_n`` is
asynchronous and active low, and its release is synchronized inside the block over two clock edges. The fabric, the
host controllers and the firmware are reset together with the block, so no response to a transfer from before a reset
is expected and none is given.

While ``rst_n`` is low, and until the synchronized release reaches the logic, every VALID and READY output of the block
is low. No READY output, ``apb_pready`` included, is high before the third rising edge of ``clk`` after ``rst_n``
rises, and ``mem_bready`` and ``mem_rready`` rise at that edge. No port therefore accepts a transfer while the logic
behind it is in reset. A transfer that a master presents in the first cycle after ``rst_n`` rises waits until the port
raises READY, and then completes normally. This holds for an APB access too. After a reset every register holds its
reset value, all queues are empty and all windows are disabled.

Each host also has a link status, ``host_link_up[h]``, synchronous to ``clk``. A link that is up when the reset is
released counts as up from the first cycle, with no rise cycle. A link-down affects only that host and is described in
`Link down`_.

Ports
-----

Clock, reset and link
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 10 10 55

   * - Signal
     - Direction
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock for every port
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``host_link_up``
     - in
     - 4
     - Bit h is high while the PCIe link of host h is up

Host inbound slave
~~~~~~~~~~~~~~~~~~

Every signal is an array of four, indexed by host. The prefix is ``hin_``.

.. list-table::
   :header-rows: 1
   :widths: 25 10 10 55

   * - Signal
     - Direction
     - Width
     - Meaning
   * - ``awvalid``, ``awready``
     - in, out
     - 1
     - Write address handshake
   * - ``awid``
     - in
     - 8
     - Write ID, returned on ``bid``
   * - ``awaddr``
     - in
     - 64
     - Host address of the first byte
   * - ``awlen``, ``awsize``, ``awburst``
     - in
     - 8, 3, 2
     - Burst length minus one, beat size, burst type
   * - ``awuser``
     - in
     - 3
     - BAR number that the host address falls in
   * - ``wvalid``, ``wready``
     - in, out
     - 1
     - Write data handshake
   * - ``wdata``, ``wstrb``, ``wlast``
     - in
     - 256, 32, 1
     - Write data, byte strobes, last beat
   * - ``bvalid``, ``bready``
     - out, in
     - 1
     - Write response handshake
   * - ``bid``, ``bresp``
     - out
     - 8, 2
     - Write ID and response
   * - ``arvalid``, ``arready``
     - in, out
     - 1
     - Read address handshake
   * - ``arid``, ``araddr``, ``arlen``, ``arsize``, ``arburst``, ``aruser``
     - in
     - 8, 64, 8, 3, 2, 3
     - As for the write address channel
   * - ``rvalid``, ``rready``
     - out, in
     - 1
     - Read data handshake
   * - ``rid``, ``rdata``, ``rresp``, ``rlast``
     - out
     - 8, 256, 2, 1
     - Read ID, data, response and last beat

Host outbound master
~~~~~~~~~~~~~~~~~~~~

Every signal is an array of four, indexed by host. The prefix is ``hout_``.

.. list-table::
   :header-rows: 1
   :widths: 25 10 10 55

   * - Signal
     - Direction
     - Width
     - Meaning
   * - ``awvalid``, ``awready``
     - out, in
     - 1
     - Write address handshake
   * - ``awid``
     - out
     - 9
     - 0x100 for a flush record, 0x101 for an MSI-X message, the firmware ID with bit 8 clear for firmware traffic
   * - ``awaddr``, ``awlen``, ``awsize``, ``awburst``
     - out
     - 64, 8, 3, 2
     - Host address and burst
   * - ``wvalid``, ``wready``, ``wdata``, ``wstrb``, ``wlast``
     - out, in, out, out, out
     - 1, 1, 256, 32, 1
     - Write data channel
   * - ``bvalid``, ``bready``, ``bid``, ``bresp``
     - in, out, in, in
     - 1, 1, 9, 2
     - Write response channel
   * - ``arvalid``, ``arready``, ``arid``, ``araddr``, ``arlen``, ``arsize``, ``arburst``
     - out, in, out, out, out, out, out
     - 1, 1, 9, 64, 8, 3, 2
     - Read address channel, used by firmware reads only
   * - ``rvalid``, ``rready``, ``rid``, ``rdata``, ``rresp``, ``rlast``
     - in, out, in, in, in, in
     - 1, 1, 9, 256, 2, 1
     - Read data channel

Memory master
~~~~~~~~~~~~~

The prefix is ``mem_``.

.. list-table::
   :header-rows: 1
   :widths: 25 10 10 55

   * - Signal
     - Direction
     - Width
     - Meaning
   * - ``awvalid``, ``awready``
     - out, in
     - 1
     - Write address handshake
   * - ``awid``
     - out
     - 7
     - Host number of the write
   * - ``awaddr``, ``awlen``, ``awsize``, ``awburst``
     - out
     - 52, 8, 3, 2
     - Memory address (64-byte aligned), beats minus one (0 to 3), size 6, INCR
   * - ``awuser``
     - out
     - 1
     - Persistent write. B must not return until the write is protected.
   * - ``wvalid``, ``wready``, ``wdata``, ``wstrb``, ``wlast``
     - out, in, out, out, out
     - 1, 1, 512, 64, 1
     - Write data channel
   * - ``bvalid``, ``bready``, ``bid``, ``bresp``
     - in, out, in, in
     - 1, 1, 7, 2
     - Write response channel. ``bready`` is held high out of reset.
   * - ``arvalid``, ``arready``
     - out, in
     - 1
     - Read address handshake
   * - ``arid``
     - out
     - 7
     - Read tracker index (0 to 127)
   * - ``araddr``, ``arlen``, ``arsize``, ``arburst``
     - out
     - 52, 8, 3, 2
     - As for the write address channel
   * - ``rvalid``, ``rready``, ``rid``, ``rdata``, ``rresp``, ``rlast``
     - in, out, in, in, in, in
     - 1, 1, 7, 512, 2, 1
     - Read data channel. ``rready`` is held high out of reset.

Firmware slave
~~~~~~~~~~~~~~

The prefix is ``fw_``. The channels are those of the host inbound slave without ``awuser`` and ``aruser``, with an
8-bit ID, a 48-bit address and 256-bit data.

APB
~~~

.. list-table::
   :header-rows: 1
   :widths: 25 10 10 55

   * - Signal
     - Direction
     - Width
     - Meaning
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1
     - APB4 control
   * - ``apb_paddr``
     - in
     - 16
     - Byte address in the management file
   * - ``apb_pwdata``, ``apb_pstrb``
     - in
     - 32, 4
     - Write data and strobes
   * - ``apb_pprot``
     - in
     - 3
     - Ignored
   * - ``apb_pready``
     - out
     - 1
     - High in the first access cycle of a write and the second access cycle of a read, once the block is out of
       reset
   * - ``apb_prdata``, ``apb_pslverr``
     - out
     - 32, 1
     - Read data and error

AXI subset
~~~~~~~~~~

No port carries AxLOCK, AxCACHE, AxPROT, AxQOS, AxREGION, WUSER, BUSER or RUSER. Exclusive accesses do not exist, so
EXOKAY is never returned. The other AXI4 handshake and ordering rules hold on every port, during link-down included.

.. list-table:: ID and user signals
   :header-rows: 1
   :widths: 25 75

   * - Port
     - Use
   * - Host inbound slave
     - AxUSER is the BAR number. B returns in AW order with ``bid`` equal to ``awid``. R returns in AXI order per ID,
       and the order between IDs is free.
   * - Host outbound master
     - IDs 0x100 (records) and 0x101 (messages) for traffic of the bridge, and the firmware ID for firmware traffic.
   * - Memory master
     - AWID is the host number, so each host's writes stay in order. ARID is the read tracker, so reads may return out
       of order. AWUSER is the persistent bit.
   * - Firmware slave
     - Responses keep AXI order per ID.

Host inbound access
-------------------

Supported bursts
~~~~~~~~~~~~~~~~

A host burst must be INCR with AxSIZE 5 (32 bytes), at most 256 bytes long ((AxLEN+1) x 32), and must not cross a
4 KiB boundary. The boundary check uses the beat addresses, starting from AxADDR with bits [4:0] cleared. WLAST must be
asserted on beat AxLEN, and the bridge counts beats by AxLEN. A start address that is not 32-byte aligned is accepted,
the first beat then covers the whole aligned 32 bytes, and the bytes written are those set in WSTRB. Every other burst
is refused with a fault (`Faults`_).

BAR 0 holds the host register file. Every other BAR number is looked up in the host's windows.

Register access
~~~~~~~~~~~~~~~

An access with AxUSER 0 is a register access at offset AxADDR[11:0], and the higher address bits are ignored. It must be
a single beat (AxLEN 0) of an INCR burst with AxSIZE 5, the offset must be 4-byte aligned and must name a register of
the host register file. A write must also set all four strobes of its 32-bit lane. Strobes outside that lane are
ignored. Anything else is refused with cause 4 (register), even where the burst itself is also unsupported.

The register occupies lane AxADDR[4:2] of the beat. A write takes its data from that lane, and a read returns the
value in that lane with every other lane zero. A write to a read-only register is ignored and a read of a write-only
register returns 0, both with OKAY.

A register write gets its B once its W beat has been accepted. The register read returns on R with OKAY.

Window lookup and translation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Window w of host h is programmed over APB (`Management file (APB)`_). Its SIZE gives the window size as log2 bytes,
and mask is the set of address bits below SIZE. The window matches an access when:

- the window is enabled;
- its BAR attribute equals AxUSER;
- ``(AxADDR[63:12] & ~mask) == (BASE[63:12] & ~mask)``.

When several windows match, the lowest index wins. The memory address is
``(XLAT & ~mask) | (AxADDR & mask)``, 52 bits wide, where the low 12 bits always come from AxADDR. Only the start
address is looked up, and a burst never leaves the 4 KiB page of its start.

An access that matches no window is refused with cause 1 (miss). A write through a window without the write
permission, or a read through a window without the read permission, is refused with cause 2 (permission). The
request hits a window only if the window is enabled in every cycle from the cycle after the address handshake to the
cycle the lookup ends, and a burst that passed its lookup completes with that window's translation, attributes and
group even if the window is disabled meanwhile. A window enabled while a request is in its lookup is therefore a miss
for that request, because its compare may have been made against the settings the window had while disabled.

The lookup ends two cycles after the address handshake, or three cycles for a read whose AR handshake falls in the same
cycle as an AW. While the host's stream or W queue is full, the request waits in the lookup and samples the enable again
in every cycle, so its lookup can end any number of cycles after the handshake. The wait includes the cycles in which a
request is held before its lookup starts (behind the other channel's request or a request ahead of it). A window that is
disabled during that wait turns the request into a miss, even if it is enabled again before the lookup ends.

Writes
~~~~~~

A write that hits a window gets its B with OKAY once its last W beat has been accepted (posted semantics). It is
split at 256-byte boundaries of the memory address into at most two segments. Each segment is one memory burst that
covers the 64-byte lines from its first beat to its last, with the strobes of the bytes that the host wrote and zero
strobes elsewhere. AWUSER carries the window's persistent attribute. Every segment of host h appears on the memory
port with AWID h and in the order of acceptance on the host slave, so writes of one host are never reordered, lost or
duplicated. A segment is issued only after the last W beat of its host burst has been accepted, so a write never
reaches memory in part.

The host slave accepts one W beat per cycle with no bubble between bursts. ``hin_wready`` is decoded from registers of
the host's own ingress alone, with no combinational path from an input port or from another host.

Reads
~~~~~

A read that hits a window is split like a write. Each segment is one memory burst with ARID equal to the read tracker
that serves it. The host receives AxLEN+1 beats of 32 bytes from the aligned beat addresses. A beat whose memory beat
had an error carries the fabric's response (SLVERR or DECERR). Reads with one ID return in order, and reads with
different IDs may return in any order.

A host may have at most RD_SLOTS reads outstanding, register, FLUSH_SYNC and refused reads included. A read counts
from its AR handshake and leaves the count after its last R beat, so ARREADY, which stays low while the host is at
that limit, rises in the next cycle at the earliest.

Faults
~~~~~~

A refused access never reaches memory or a register. A refused write has every W beat accepted and dropped, and gets
one B with SLVERR after its last beat, in AW order with the other writes. A refused read returns AxLEN+1 beats with
SLVERR and zero data, in AXI order for its ID. Each refused access pushes one fault record into the host's fault
queue in the cycle after its lookup ends, or, for a register write refused for its strobes, in the cycle after its W
beat is accepted. When the queue is full the record is dropped, and FAULT_OVF is set.

The cause is checked in this order, and the first that applies is recorded:

.. list-table:: Fault causes
   :header-rows: 1
   :widths: 10 20 70

   * - Code
     - Cause
     - Condition
   * - 4
     - register
     - AxUSER 0 and the access breaks a rule of `Register access`_
   * - 3
     - burst
     - AxUSER not 0 and the burst is not supported
   * - 1
     - miss
     - No enabled window matches
   * - 2
     - permission
     - The first matching window lacks the permission

The fault record has four 32-bit words and is read through FAULT_HEAD0 to FAULT_HEAD3.

.. list-table:: Fault record
   :header-rows: 1
   :widths: 15 15 70

   * - Word
     - Bits
     - Field
   * - 0
     - 31:0
     - AxADDR[31:0]
   * - 1
     - 31:0
     - AxADDR[63:32]
   * - 2
     - 7:0
     - AxID
   * - 2
     - 15:8
     - AxLEN
   * - 2
     - 18:16
     - AxUSER (BAR)
   * - 2
     - 19
     - 1 for a write, 0 for a read
   * - 2
     - 23:20
     - Cause
   * - 2
     - 26:24
     - AxSIZE
   * - 2
     - 29:28
     - AxBURST
   * - 3
     - 31:0
     - Zero

Bits not listed read 0.

Host register file
------------------

Every host has its own register file at BAR 0. Registers are 32 bits wide. Offsets not listed are refused with a
register fault.

.. list-table::
   :header-rows: 1
   :widths: 18 14 9 14 45

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x47440100
     - Block identifier
   * - 0x004
     - HOST_INFO
     - RO
     - host number
     - [1:0] host number
   * - 0x010
     - FLUSH_REQ
     - WO
     - none
     - [15:0] tag, [17:16] group
   * - 0x020 + 4g
     - FLUSH_SYNC[g]
     - RO
     - none
     - Held read of group g. [15:0] sequence, [23:16] status
   * - 0x100 + 0x20g
     - GRP_RECORD_LO[g]
     - RW
     - 0
     - [31:4] record address bits 31:4. Bits 3:0 read 0 and ignore writes.
   * - 0x104 + 0x20g
     - GRP_RECORD_HI[g]
     - RW
     - 0
     - Record address bits 63:32
   * - 0x108 + 0x20g
     - GRP_COALESCE[g]
     - RW
     - 0
     - [15:0] coalescing time in cycles
   * - 0x10C + 0x20g
     - GRP_ERR[g]
     - W1C
     - 0
     - [0] sticky persistent write error
   * - 0x110 + 0x20g
     - GRP_SEQ[g]
     - RO
     - 0
     - [15:0] last assigned sequence, [31:16] last completed sequence
   * - 0x200
     - MEM_ERR
     - W1C
     - 0
     - [0] sticky error on a non-persistent write
   * - 0x300
     - DB
     - RO
     - 0
     - Doorbell bits. Bits [8s+7:8s] are rung by host s.
   * - 0x304
     - DB_CLR
     - WO
     - none
     - Clears every DB bit written 1
   * - 0x308
     - DB_MASK
     - RO
     - 0xFFFFFFFF
     - 1 masks the DB bit from the doorbell vector
   * - 0x30C
     - DB_MASK_SET
     - WO
     - none
     - Sets every DB_MASK bit written 1
   * - 0x310
     - DB_MASK_CLR
     - WO
     - none
     - Clears every DB_MASK bit written 1
   * - 0x320 + 4p
     - DB_SET[p]
     - WO
     - none
     - [7:0] bits to set in DB[8h+7:8h] of host p, where h is the writing host
   * - 0x400 + 4i
     - SPAD[i]
     - RW
     - 0
     - Scratchpad i (0 to 15), shared by all hosts and APB
   * - 0x500 + 4k
     - FAULT_HEAD[k]
     - RO
     - 0
     - Word k (0 to 3) of the oldest fault record, 0 when the queue is empty
   * - 0x510
     - FAULT_POP
     - WO
     - none
     - Any write removes the oldest record, and has no effect on an empty queue
   * - 0x514
     - FAULT_COUNT
     - RO
     - 0
     - [4:0] records in the queue (0 to 16)
   * - 0x518
     - FAULT_OVF
     - W1C
     - 0
     - [0] a fault record was dropped
   * - 0x800 + 16v
     - MSIX_ADDR_LO[v]
     - RW
     - 0
     - [31:2] message address bits 31:2. Bits 1:0 read 0 and ignore writes.
   * - 0x804 + 16v
     - MSIX_ADDR_HI[v]
     - RW
     - 0
     - Message address bits 63:32
   * - 0x808 + 16v
     - MSIX_DATA[v]
     - RW
     - 0
     - Message data
   * - 0x80C + 16v
     - MSIX_CTRL[v]
     - RW
     - 1
     - [0] vector mask
   * - 0x900
     - MSIX_PBA
     - RO
     - 0
     - [7:0] pending bit of each vector

Bits not listed read 0 and ignore writes. The group index g runs from 0 to 3, the peer p from 0 to 3 and the vector v
from 0 to 7.

Register ordering
~~~~~~~~~~~~~~~~~

Register operations travel in the host's stream with its reads and writes. A write that another host can see (a
DB_SET, including one to the writing host, or a SPAD write) takes effect only once every memory write that the host
issued before it has retired on the memory port, so a peer woken by a doorbell reads the new data. Later register
operations of the same host wait behind it, while its memory traffic continues. A register read returns a value that
includes the effect of every earlier register write of the same host, and that was current at some cycle between the
read's AR handshake and its R handshake.

FLUSH_REQ, FLUSH_SYNC and writes of GRP_RECORD, GRP_COALESCE and GRP_ERR do not enter the register queue, but they keep
stream order, so they wait while a register operation ahead of them waits at the ordering point. A flush requested
after such a write sees its effect.

Flush protocol
--------------

Epochs and sequence numbers
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each group of a host has a current epoch. A write through a persistent window counts in the current epoch of the
window's group from its acceptance until its memory B. A write through a window without the persistent attribute never
counts in an epoch, so a flush speaks for persistent windows only.

A FLUSH_REQ write or a FLUSH_SYNC read of group g closes the current epoch of g, takes the group's next sequence
number and becomes a pending flush of g. The epoch it closes holds exactly the persistent writes of group g that the
host's stream accepted after the previous flush of g and before this one. The stream order is the order of the AW and
AR handshakes on the host slave, with the AW first when both are in one cycle.

Sequence numbers are 16 bits and kept per host and group. The first flush after reset gets 1, and the count wraps from
0xFFFF to 0x0000. GRP_SEQ shows the last sequence assigned and the last completed, both 0 before the first flush.

Completion and status
~~~~~~~~~~~~~~~~~~~~~

A group's flushes complete in sequence order. The oldest pending flush completes once every write of its epoch has
received its memory B, so a flush of an empty epoch completes as soon as it is the oldest. Its status is error (2) if
the epoch's error bit or GRP_ERR is set at that moment, and success (1) otherwise. A success status for sequence n
therefore means that every persistent write that the host sent to the group before flush n is in the fabric's
protected image.

The epoch's error bit is set by a persistent write of that epoch that receives SLVERR or DECERR on memory B, or that
is dropped at a link-down. The same events set GRP_ERR. An error on a non-persistent write sets MEM_ERR instead.

Flush records and coalescing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A completed FLUSH_REQ joins the group's open batch. The first completion opens a batch and starts its timer with the
value of GRP_COALESCE. When the timer expires, the batch closes and one record of its last flush is written to the
group's record address, followed by the group's MSI-X message (vector g). A completion whose status differs from the
open batch's closes that batch first and then opens its own. The batch closes GRP_COALESCE cycles after its first
completion, and a completion in that closing cycle still joins it. With GRP_COALESCE 0 the batch closes in the cycle of
its first completion, so every completion gets its own record. Completions of FLUSH_SYNC never join a batch and never
close one.

The record is one 16-byte write on the host outbound master with AWID 0x100, AxLEN 0, AxSIZE 5 and INCR. The address
is GRP_RECORD as held when the record is queued for the host outbound master, which can be earlier than its AW while
the master is busy. The data sits in lane AxADDR[4] and the 16 strobes of that lane are
set. The record's AW always precedes the AW of its message.

.. list-table:: Flush record
   :header-rows: 1
   :widths: 15 15 70

   * - Word
     - Bits
     - Field
   * - 0
     - 15:0
     - Tag of the batch's last flush
   * - 0
     - 23:16
     - Group
   * - 0
     - 31:24
     - Status: 1 success, 2 error
   * - 1
     - 15:0
     - Sequence of the batch's last flush
   * - 1
     - 31:16
     - Zero
   * - 2
     - 31:0
     - Host number
   * - 3
     - 31:0
     - Zero

Records of one group are sent in sequence order, and the records of different groups may be sent in any order. A
record's status is the status of every flush that it covers.

FLUSH_SYNC
~~~~~~~~~~

A FLUSH_SYNC read is a flush that answers on R instead of writing a record. It returns when it completes, with its own
sequence number in bits [15:0] and its status in bits [23:16]. A held FLUSH_SYNC delays later reads with the same ID
only. Later writes of the host continue and count in the next epoch.

Clearing GRP_ERR
~~~~~~~~~~~~~~~~

Writing 1 to GRP_ERR[0] records a clear with the group's next sequence number s. The clear is applied just before flush
s completes, or one cycle after the group has no pending flush, whichever comes first. A flush that is still in the
host's stream does not count as pending. Flushes requested before the clear therefore still report error. An error whose
memory B is handshaken on the memory port in the cycle of the clear's W handshake or later, and before the clear is
applied, sets an error-after-clear bit of the group, and applying the clear loads GRP_ERR from that bit instead of
clearing it. Such an error therefore survives the clear, however long the clear waits in the host's stream or at the
ordering point. A write dropped at a link-down counts as such an error for a clear whose W handshake came before the
fall. Whether it survives a clear written after the rise is free.

While a clear is pending, a second clear with the same sequence number, with no flush requested in between, restarts the
error-after-clear bit from the errors since its own W handshake. A second clear with a later sequence number is ignored,
because restarting the bit then could let a flush report success for a write that was lost. The first clear keeps its
sequence number and its bit, and a host that still reads GRP_ERR set once that clear has been applied clears again.

The clear never touches the error bit of an epoch, so a write lost in the epoch that the next flush covers still makes
that flush report error. GRP_ERR reads the sticky bit as it stands, before any pending clear.

MSI-X
-----

Vectors 0 to 3 serve the groups, 4 the doorbell and 5 the fault queue, and 6 and 7 are unused. A message is one
32-bit write of MSIX_DATA to the MSIX_ADDR of the vector on the host outbound master, with AWID 0x101, AxLEN 0, AxSIZE
5, INCR, the data in lane ADDR[4:2] and the four strobes of that lane set.

The vector's mask, address and data are read when the message is granted on the outbound master. If the vector is
masked then, the message is not sent and the vector's PBA bit is set instead. When a vector with its PBA bit set is
unmasked, the pending message is sent and the PBA bit cleared. B responses to records and messages are ignored.

.. list-table:: Message sources
   :header-rows: 1
   :widths: 20 80

   * - Vector
     - Event
   * - 0 to 3
     - A flush record of that group has been sent
   * - 4
     - A DB bit that is not masked becomes set, or a set DB bit is unmasked
   * - 5
     - The fault queue goes from empty to not empty

Events of one vector that occur before its message is granted may be merged into one message.

Doorbells and scratchpads
-------------------------

Each host owns a 32-bit DB register. Host s rings host p by writing DB_SET[p], which sets bits [8s+7:8s] of DB in host
p from the written byte. Host p clears its own bits with DB_CLR and controls its doorbell vector with DB_MASK_SET and
DB_MASK_CLR. The set and clear pairs mean that no agent ever needs a read-modify-write of shared state.

The 16 scratchpads are shared by all hosts and by APB. A host reaches them at BAR 0 offset 0x400, firmware at APB
offset 0x0100.

Outbound access
---------------

Firmware reaches host memory through 32 outbound windows, 8 per host. Outbound window (h, w) matches a firmware access
when it is enabled and ``(AxADDR[47:12] & ~mask) == (BASE[47:12] & ~mask)``, and the lowest index 8h+w wins. The access
is forwarded on host h's outbound master with the address ``(XLAT & ~mask) | (AxADDR & mask)``, the firmware's AxLEN,
AxSIZE and AxBURST, and the firmware ID with bit 8 clear. The host's responses, data and RLAST are returned to the
firmware unchanged, with the firmware ID.

A firmware burst must be INCR with AxSIZE 5 and must not cross a 4 KiB boundary. An unsupported burst, or an access that
matches no window, is not forwarded. A write gets its W beats accepted and one B with SLVERR, and a read gets AxLEN+1
beats with SLVERR and zero data. A refusal that waits behind earlier bursts of its ID is carried out when they have
completed. OUT_MISS is set, and OUT_MISS_ADDR records the address of the first refusal carried out while OUT_MISS was
clear.

A response with SLVERR or DECERR from the host (on B or any R beat) is returned to the firmware, and the window is
disabled by clearing its OUT_EN bit and setting its OUT_FAULT bit. The window is disabled from the cycle after the
erring B or R beat is first presented to the firmware, so an OUT_SET_EN that completes before then leaves it disabled.
Whether an access that was accepted before its window is disabled, and still waits then for the in-flight limits, an
earlier burst of its ID or its host's outbound master, is forwarded or refused is free. Bursts with one firmware ID are
forwarded to one host at a time, so a burst to another host waits until the earlier ones have completed, and responses
keep AXI order per ID.

On each host outbound master, records and messages take priority over firmware traffic between bursts.

Management file (APB)
---------------------

The management file is an APB4 slave. A write completes in its first access cycle and a read in its second (one
wait state), with PREADY low in between. A write must set all four bits of ``apb_pstrb``. An
address that is not 4-byte aligned or names no register, and a write with other strobes, get PSLVERR and have no
effect. A write to a read-only register is ignored without error, and a write-only register reads as 0.

.. list-table:: Global registers
   :header-rows: 1
   :widths: 18 18 9 12 43

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ID
     - RO
     - 0x47440100
     - Block identifier
   * - 0x0004
     - LINK_STATUS
     - RO
     - 0
     - [3:0] ``host_link_up`` as currently sampled
   * - 0x0010 + 4h
     - DRR_WEIGHT[h]
     - RW
     - 1
     - [3:0] memory scheduling weight of host h. 0 acts as 1.
   * - 0x0020
     - OUT_MISS
     - W1C
     - 0
     - [0] a firmware access was refused
   * - 0x0024
     - OUT_MISS_ADDR_LO
     - RO
     - 0
     - Address bits 31:0 of the first refused firmware access since OUT_MISS was cleared
   * - 0x0028
     - OUT_MISS_ADDR_HI
     - RO
     - 0
     - [15:0] address bits 47:32 of the same access
   * - 0x0100 + 4i
     - SPAD[i]
     - RW
     - 0
     - Scratchpad i (0 to 15)

.. list-table:: Inbound windows of host h, at 0x1000 + 0x400h
   :header-rows: 1
   :widths: 18 18 9 12 43

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000 + 0x20w
     - WIN_BASE_LO[w]
     - RW
     - 0
     - [31:12] host address bits 31:12
   * - 0x004 + 0x20w
     - WIN_BASE_HI[w]
     - RW
     - 0
     - Host address bits 63:32
   * - 0x008 + 0x20w
     - WIN_SIZE[w]
     - RW
     - 12
     - [5:0] log2 of the window size in bytes, 12 to 52
   * - 0x00C + 0x20w
     - WIN_XLAT_LO[w]
     - RW
     - 0
     - [31:12] memory address bits 31:12
   * - 0x010 + 0x20w
     - WIN_XLAT_HI[w]
     - RW
     - 0
     - [19:0] memory address bits 51:32
   * - 0x014 + 0x20w
     - WIN_ATTR[w]
     - RW
     - 0
     - [0] read, [1] write, [2] persistent, [5:4] group, [10:8] BAR
   * - 0x200
     - WIN_EN
     - RO
     - 0
     - [15:0] window enables
   * - 0x204
     - WIN_SET_EN
     - WO
     - none
     - Enables every window written 1
   * - 0x208
     - WIN_CLR_EN
     - WO
     - none
     - Disables every window written 1
   * - 0x20C
     - WIN_BUSY
     - RO
     - 0
     - [15:0] bit w is set while window w has requests in flight
   * - 0x210
     - FAULT_CNT
     - RO
     - 0
     - Faults of host h, dropped records included, saturating at 0xFFFFFFFF
   * - 0x214
     - FAULT_DROP_CNT
     - RO
     - 0
     - Fault records of host h dropped on a full queue, saturating
   * - 0x218
     - MEM_ERR_CNT
     - RO
     - 0
     - Memory B errors on writes of host h, saturating

.. list-table:: Outbound windows, window (h, w) at 0x2000 + 0x20(8h+w), control of host h at 0x2400 + 0x10h
   :header-rows: 1
   :widths: 18 18 9 12 43

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x2000 + 0x20n
     - OUT_BASE_LO[n]
     - RW
     - 0
     - [31:12] firmware address bits 31:12
   * - 0x2004 + 0x20n
     - OUT_BASE_HI[n]
     - RW
     - 0
     - [15:0] firmware address bits 47:32
   * - 0x2008 + 0x20n
     - OUT_SIZE[n]
     - RW
     - 12
     - [5:0] log2 of the window size in bytes, 12 to 48
   * - 0x200C + 0x20n
     - OUT_XLAT_LO[n]
     - RW
     - 0
     - [31:12] host address bits 31:12
   * - 0x2010 + 0x20n
     - OUT_XLAT_HI[n]
     - RW
     - 0
     - Host address bits 63:32
   * - 0x2400 + 0x10h
     - OUT_EN[h]
     - RO
     - 0
     - [7:0] enables of the windows of host h
   * - 0x2404 + 0x10h
     - OUT_SET_EN[h]
     - WO
     - none
     - Enables every window written 1
   * - 0x2408 + 0x10h
     - OUT_CLR_EN[h]
     - WO
     - none
     - Disables every window written 1
   * - 0x240C + 0x10h
     - OUT_FAULT[h]
     - W1C
     - 0
     - [7:0] window disabled by a host error response

Bits not listed read 0 and ignore writes. In the tables, n = 8h+w.

A write to WIN_BASE, WIN_SIZE, WIN_XLAT or WIN_ATTR of a window that is enabled or busy gets PSLVERR and has no effect,
and so does a write to OUT_BASE, OUT_SIZE or OUT_XLAT of an outbound window that is enabled. A WIN_SIZE write outside
12 to 52, or an OUT_SIZE write outside 12 to 48, gets PSLVERR and has no effect. A window whose BAR attribute is 0
never matches. FAULT_CNT, FAULT_DROP_CNT and MEM_ERR_CNT count an event at most 8 cycles after it occurs.

Window reprogramming
~~~~~~~~~~~~~~~~~~~~

Firmware writes the window's bit to WIN_CLR_EN and polls WIN_BUSY until the bit clears. It then writes WIN_BASE,
WIN_SIZE, WIN_XLAT and WIN_ATTR, and finally WIN_SET_EN.

WIN_BUSY counts the segments that passed lookup through the window and have not finished, reads included. A write
segment finishes at its memory B, or, if it is dropped at a link-down, once its remaining W beats have been taken. A
read segment finishes once its last data has been passed to the host port or discarded, which can be a few cycles before
the host accepts the last R beat. The count is raised in the same cycle that samples the enable, so once the WIN_CLR_EN
write has completed, any later read of WIN_BUSY shows the bit set while a request that hit the window is unfinished. The
bit clears at most 8 cycles after the last such segment finishes.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - A read of host h against writes of host h to the same bytes
     - The read returns every byte of the writes that the stream accepted before it. A write accepted after the read
       may pass it, so for each byte either value is allowed while the two are in flight together.
   * - Accesses of different hosts to one address
     - The order is free. A read returns, for each byte, a value that the byte held at some point between the read's
       acceptance and its data.
   * - DB_SET and DB_CLR on one bit in one cycle
     - Set wins.
   * - GRP_ERR set by a memory B error and cleared in one cycle
     - Set wins, and the error counts as arriving after the clear.
   * - One scratchpad written by several sources in one cycle
     - The writes are applied in the order host 0, 1, 2, 3, APB, so the last one wins. The cycle is the one in which
       each write reaches the register file. Host register operations pass the ordering point one per cycle, so writes
       that several hosts issue in one cycle reach it in the ordering point's order, not together.
   * - Window enable changed while requests are looked up
     - A request hits the window only if it was enabled in every cycle of the lookup, which lasts longer than usual
       while the host's stream is full. An enable that rises or falls during the lookup gives a miss.
   * - WIN_CLR_EN against a burst in progress
     - A burst that passed lookup completes with the old translation and is counted in WIN_BUSY until it finishes.
   * - Fault pushed and popped in one cycle on a full queue
     - The pop is applied first, so the new record is queued and not dropped.
   * - Flush request against the B that drains the epoch it closes
     - The flush completes after that B, whichever of the two reaches the bridge first, and never waits for a write
       accepted after it.
   * - Register write behind earlier memory writes
     - A DB_SET or SPAD write waits until the host's earlier memory writes have retired. Other hosts may see the
       register change and the memory writes in either order only until then.
   * - MSI-X unmask in the cycle of a new event of the same vector
     - One message is sent after both, and the PBA bit ends clear.
   * - PBA bit set by a masked vector in the cycle its pending message is taken
     - Set wins. One more message is sent after the next unmask.
   * - OUT_SET_EN and a host error response on the same outbound window in one cycle
     - The error wins. The window ends disabled with its OUT_FAULT bit set.
   * - Firmware AW and AR refused in one cycle while OUT_MISS is clear
     - OUT_MISS_ADDR records the address of the write.

Memory errors
-------------

An error response on memory B (SLVERR or DECERR) is never reported to the host on its own B, which was sent when the
write was posted. A persistent write sets its epoch's error bit and GRP_ERR, and a non-persistent write sets MEM_ERR.
Every memory B error of host h also counts in MEM_ERR_CNT. An error on memory R is passed on the affected host beats.

Link down
---------

A link-down affects host h only. It starts in the first cycle that ``host_link_up[h]`` is sampled low (the fall cycle),
and ends in the first cycle that it is sampled high again (the rise cycle). The port logic keeps running, keeps the AXI
handshake rules and answers the host instead of ignoring it.

From the fall cycle, every transfer on host h's inbound slave completes with SLVERR, the remaining W beats of a burst in
progress included. A request whose address handshake came before the fall cycle is accepted work, however late its
window lookup ends, even after the rise, and follows the rules below. Only a request whose address handshake falls in
the link-down, from the fall cycle to the rise cycle, is discarded with no side effect. A refused access whose lookup
ends in the fall cycle or later pushes no fault record and is not counted in FAULT_CNT, unless its address handshake
came after the rise cycle. Reads that were accepted before the fall and have not started on R are answered at once with
SLVERR beats and zero data in AXI order, and a read already started on R finishes with SLVERR beats. A beat that is
already presented on R when the link falls keeps its value until it is accepted, as AXI requires, and every later beat
carries SLVERR and zero data. A write whose last W beat was accepted before the fall keeps its OKAY B and goes to
memory. A write whose last W beat was not accepted before the fall is dropped. It never reaches memory, and if it is
persistent it sets its epoch's error bit and GRP_ERR once its remaining W beats have been taken and every earlier write
of the host has retired, so whether a flush of an earlier epoch that completes after the fall reports error is free. The
first flush that covers the dropped write reports error even if the new driver clears GRP_ERR first.

Pending flushes of host h still complete in order, and their sequence numbers stay used, but they write no record and
send no message. A held FLUSH_SYNC is answered with SLVERR. Register writes follow the rules for writes above. Register
operations of host h that were accepted before the fall and have not yet taken effect are discarded, a GRP_ERR clear
included. A FLUSH_SYNC among them, or a FLUSH_REQ whose W beat was accepted before the fall, still takes its sequence
number and a place among the pending flushes, and completes silently. A FLUSH_REQ whose W beat was not accepted before
the fall is dropped like any write and takes no sequence number.

Records and messages for host h that have not been issued on its outbound master are dropped, and those already issued
complete there normally.

A firmware AW or AR presented on host h's outbound master in the fall cycle or earlier completes there normally.
Firmware accesses to host h that were accepted before the rise cycle and had not been issued when the link fell are
dropped, also when they wait in the window lookup until after the rise, and stay dropped after the rise. They get SLVERR
as described for a refused firmware access, after the earlier responses of their ID and without setting OUT_MISS.

At the clock edge that ends the fall cycle, host h's register file returns to its reset values, except GRP_ERR and the
sequence numbers. The fault queue is emptied, and DB_MASK and every MSI-X vector become masked. The scratchpads, the
windows and the management file keep their contents. A peer that rings host h while its link is down sets DB bits, which
raise the doorbell vector once the new driver unmasks them. A DB_SET that reaches host h's register file in the fall
cycle itself is cleared by that reset.

Host h is accepted again from the cycle after the rise cycle.

Quiesce and status
------------------

The power-loss drain sequencer stops the hosts through a four-phase quiesce handshake and reads the flush state of
every host and group through a status port. Both are synchronous to ``clk``. The sequencer itself is described in the
drain sequencer specification.

.. list-table::
   :header-rows: 1
   :widths: 30 10 10 50

   * - Signal
     - Direction
     - Width
     - Meaning
   * - ``drain_bridge_quiesce_req``
     - in
     - 1
     - Quiesce request, driven from a register of the sequencer
   * - ``bridge_drain_quiesce_ack``
     - out
     - 1
     - Quiesce acknowledge, a register
   * - ``drain_bridge_status_host``, ``drain_bridge_status_group``
     - in
     - 2, 2
     - Host and group whose status is read
   * - ``bridge_drain_status``
     - out
     - 43
     - Status of that host and group, fields below

Quiesce
~~~~~~~

Let cycle t be the first cycle in which ``drain_bridge_quiesce_req`` is high. The bridge registers the request, and
from cycle t+1 for as long as the registered request is high, ``hin_awready`` and ``hin_arready`` are low on every
host, whatever the state of its link. Cycle t+1 is the drain point. An AW or AR handshake in cycle t or earlier is
accepted and handled as usual, and no AW or AR handshake completes from the drain point until the request falls.
W beats of writes accepted before the drain point are still taken, and B and R responses, register operations,
flushes, held reads, records, MSI-X messages and firmware outbound traffic go on as before.

The bridge is quiescent when every host write and register operation accepted before the drain point has been
performed, and every flush that has been given a sequence number has completed. In detail, every one of these holds:

* no ingress holds a request in its lookup, a write whose W beats are not all accepted, or a request in its ordered
  stream, and the ordering point holds no request in its pipeline;
* every write tracker is free, so every memory write has received its B or been dropped at a link-down;
* the W buffer is empty and no memory AW or W is waiting to be issued;
* every host's register queue is empty;
* every flush ring is empty.

Reads in flight, read data waiting for a host, held reads, records and MSI-X messages waiting for the outbound port,
coalescing timers and firmware traffic never hold the acknowledge back. A host that keeps RREADY low therefore cannot
stall a quiesce, except as described below for a read waiting in its stream.

The acknowledge is a register. It is high in cycle c only if the request was high in cycles c-2 and c-1 and the
bridge was quiescent at the end of cycle c-2 or later, so it is never high in cycle t+1 and it is never high while a
write accepted in cycle t is unfinished. It rises at most four cycles after the first cycle in which the bridge is
quiescent with the registered request high. Once high, it stays high while the request stays high, because nothing
new can enter the bridge. When the request falls in cycle u, the acknowledge is low from cycle u+1 and hosts are
accepted again from cycle u+1. A request that falls before it was acknowledged simply ends the quiesce.

A link-down during a quiesce is handled as usual: a write whose last W beat was not accepted is dropped, sets its
epoch's error bit and GRP_ERR and retires without a B, and the beats and responses of transfers accepted before go on
with SLVERR. The only difference is that no AW or AR handshake completes, on a link that is down or on one that comes
up during the quiesce, until the request falls. The host's write path is empty only once the remaining W beats of a
dropped write have been taken, so a controller that stops sending W after its link falls holds the quiesce until the
sequencer's limit runs out. A read accepted before the fall still holds its read tracker until its SLVERR beats are
taken on R, so a read waiting for a tracker can hold the stream in the same way.

A host's requests are performed in stream order, so a read waiting for a read tracker, a held-read slot or a register
queue entry holds back that host's later writes. A read tracker is freed only when its data has gone to the host, so a
host that keeps RREADY low with its read trackers full can hold its own writes in its stream past any drain limit. The
quiesce then times out in the sequencer, and the host's busy bit below shows the case. The other hosts' writes are
unaffected. The bridge leaves this as it is, because a PCIe requester must accept the completions of its own reads,
and a dead link takes the link-down path.

In reset the acknowledge is low and the request is not registered, so the bridge accepts again from the first cycle
after reset as specified in `Clock and reset`_.

Status port
~~~~~~~~~~~

The sequencer presents a host and a group in cycle t and takes ``bridge_drain_status`` in cycle t+3. The returned
entry describes the bridge at the end of cycle t or later, and is exact once the bridge has been quiescent for three
cycles. The fields, from the most significant, are:

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Width
     - Meaning
   * - ``seq_completed``
     - 16
     - Last completed sequence of the group, as GRP_SEQ[31:16]
   * - ``seq_assigned``
     - 16
     - Last assigned sequence of the group, as GRP_SEQ[15:0]
   * - ``last_error``
     - 1
     - The last completed flush of the group had error status. 0 before the first completion, and kept through a
       link-down as the sequence numbers are.
   * - ``error_pending``
     - 1
     - GRP_ERR of the group is set, or the error bit of an epoch of the group that no completed flush covers is set,
       the current epoch included
   * - ``trackers``
     - 8
     - Write trackers of the host in use, the same for every group
   * - ``busy``
     - 1
     - The host's ingress or ordered stream holds an accepted request not yet performed, or its register queue is not
       empty, the same for every group

A read counts as performed once it has taken a read tracker or entered the held-read queue, and a write once it has
taken its write trackers and its last W beat has been accepted. A write whose beats never come, a refused write
included, therefore shows in ``busy``, and a write held by a missing B shows in ``trackers``. After an acknowledged quiesce, every group shows its completed sequence equal to its
assigned sequence and every host shows no tracker in use and ``busy`` low. A success record or a completed sequence
with ``last_error`` low speaks for the group's persistent writes as in `Completion and status`_, and
``error_pending`` tells that some persistent write of the group since then, or before a pending GRP_ERR clear, was
lost.

Mirroring engine
----------------

The synchronous mirroring engine sits between the memory master above and the appliance fabric, and copies every
persistent write to a partner appliance over the mirror link. Its behaviour is described in the mirroring engine
specification. Its ports are listed here. Widths are those of the full-size build.

.. list-table::
   :header-rows: 1
   :widths: 30 10 10 50

   * - Signal
     - Direction
     - Width
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1, 1
     - Clock and asynchronous active-low reset, shared with the bridge
   * - ``bmem_aw*``, ``bmem_w*``, ``bmem_b*``, ``bmem_ar*``, ``bmem_r*``
     - slave
     - 
     - The bridge's memory master of `Memory master`_, with the same signals, widths and meaning
   * - ``mem_aw*``, ``mem_w*``, ``mem_b*``, ``mem_ar*``, ``mem_r*``
     - master
     - 
     - To the fabric, with the signals, widths and meaning of `Memory master`_. ``bready`` and ``rready`` are held
       high out of reset.
   * - ``link_awvalid``, ``link_awready``
     - out, in
     - 1
     - Link write address handshake
   * - ``link_awid``
     - out
     - 7
     - The AWID of the bridge's write
   * - ``link_awaddr``
     - out
     - 64
     - MIRROR_BASE as bits 63:52, the memory address as bits 51:0
   * - ``link_awlen``, ``link_awsize``, ``link_awburst``
     - out
     - 8, 3, 2
     - As on the fabric
   * - ``link_awuser``
     - out
     - 1
     - Persistent, always 1
   * - ``link_wvalid``, ``link_wready``, ``link_wdata``, ``link_wstrb``, ``link_wlast``
     - out, in, out, out, out
     - 1, 1, 512, 64, 1
     - Link write data
   * - ``link_bvalid``, ``link_bready``, ``link_bid``, ``link_bresp``
     - in, out, in, in
     - 1, 1, 7, 2
     - Link write response. ``link_bready`` is held high out of reset.
   * - ``mirror_link_up``
     - in
     - 1
     - The partner can be reached, a level from the link controller
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1
     - APB4 control of the engine's own register file
   * - ``apb_paddr``
     - in
     - 8
     - Byte address of the register
   * - ``apb_pwdata``, ``apb_pstrb``, ``apb_pprot``
     - in
     - 32, 4, 3
     - Write data, strobes and protection (ignored)
   * - ``apb_pready``, ``apb_prdata``, ``apb_pslverr``
     - out
     - 1, 32, 1
     - APB4 response
   * - ``mirror_irq``
     - out
     - 1
     - Interrupt to firmware, a level

Limits
------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Limit
     - Behaviour
   * - Bursts
     - Host bursts are INCR with 32-byte beats and at most 256 bytes, within one 4 KiB page. Firmware bursts are INCR
       with 32-byte beats and up to 256 beats, within one 4 KiB page.
   * - Pending flushes
     - At most four per group. A fifth flush, or a write to that group, waits at the ordering point until the oldest
       completes, and the host's later requests wait behind it. Other hosts continue.
   * - Held reads
     - Four reads per host wait in the held-read queue for earlier writes of the host to their lines. While the queue
       is full, the host's next read waits at the ordering point, and the host's later requests wait behind it. Other
       hosts continue.
   * - Register queue
     - Four register operations per host, the waiting peer-visible write included, wait in the register queue. A further
       register operation of that host waits at the ordering point until the oldest is applied, and the host's later
       requests wait behind it. Other hosts continue.
   * - Write trackers
     - Each write segment holds a tracker from the ordering point to its memory B. A host is always granted 16 and
       never holds more than 128. A host at its limit waits, and other hosts continue.
   * - Read trackers
     - Each read segment holds a tracker until its last data has been passed to the host port. A host is always granted
       8 and never holds more than 64.
   * - Read data
     - Memory delivers two host beats per cycle in total, so with four hosts reading each host port receives half a beat
       per cycle. A read slot behind an older slot of the same ID starts its return three cycles after that slot
       started at the earliest, so 32-byte reads on one ID return at most one beat in three cycles.
   * - Read order slots
     - RD_SLOTS per host, counted as described in `Reads`_.
   * - Ordering point
     - One segment per cycle over all hosts. Small mixed traffic (64-byte reads and writes together) is limited to half
       the combined W and R rate. Every read needs a free entry in the held-read queue, and a held read that is
       released delays the reads of every host by one cycle.
   * - Firmware
     - Each direction holds 8 distinct firmware IDs and 16 bursts in flight. Up to four further bursts are accepted
       into the window lookup and wait there, and the ones after them wait at the address handshake.
   * - MSI-X
     - Messages of a host can go out in consecutive cycles.

Performance
-----------

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Target
     - Condition
     - Required
   * - Throughput
     - All four hosts write back-to-back 256-byte bursts, B returns after a uniform 300 to 800 ns
     - Memory W utilization of at least 92% over 200,000 cycles
   * - Fairness
     - Weights 1:1:1:1 and 4:2:1:1, all hosts backlogged
     - Each host's share of write bytes within 2 points of its weight share over 100,000 cycles
   * - Isolation
     - Host 0's memory B responses held for 50 us
     - The other hosts lose at most 5% of their throughput
   * - Flush latency
     - Outbound master idle, GRP_COALESCE 0
     - The record's AW leaves at most 20 cycles after the last covered memory B
   * - FLUSH_SYNC latency
     - As above
     - R returns at most 12 cycles after the last covered memory B

Memory scheduling is a byte-weighted deficit round robin among hosts with a quantum of 64 bytes times DRR_WEIGHT. A
host that is backlogged but not ready keeps its deficit.

Protocol models
---------------

Two Murphi models, checked with rumur, cover the flush protocol and the ordering point on small configurations.

The flush model follows one host and one persistence group through persistent and non-persistent writes, FLUSH_REQ,
FLUSH_SYNC, GRP_ERR clears, error responses on memory B and a link-down. It checks that a success is reported only
when every covered write is durable, that flushes and records arrive in sequence order with one status each, that
every flush of a live link is answered exactly once and that the protocol never deadlocks. It runs with two writes,
three flushes, one clear, one link-down and four epochs, and by hand with two clears after any change to the clear
rules. Further hosts and groups, a full ring, sequence wrap, MSI-X, register values and cycle timing are left out, so
same-cycle priorities are checked by the unit testbench.

The ordering-point model steps the two-stage pipeline of the ordering point cycle by cycle with two hosts, two line
buckets, three write and three read trackers and two epochs. It checks that no read passes an earlier write of its
host to the same lines, that every line and epoch counter matches the trackers in flight, that a flush completes only
after every earlier write of its host has retired, that held reads and register operations are released exactly when
the writes ahead of them retire, that no queue overflows or tracker limit is exceeded, and that the pipeline never
deadlocks. It leaves out the memory banks and the address hash, which can only delay a read, and link-down drops,
which retire like an error response. FLUSH_SYNC and register reads take the same path as the operations it models.
