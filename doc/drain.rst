Glendive-NTB drain sequencer specification
==========================================

The power-loss drain sequencer, ``gdv_drain``, sits beside the bridge. When the power supply warns that input power
is failing, it stops the hosts from starting new work, waits until every host write that the bridge has accepted is
power-fail protected, writes a 128-byte drain log to appliance memory and tells the power controller that the
appliance may lose power. After power returns, software reads the log to learn whether the drain finished and how far
each persistence group's flushes got. Firmware can start the same sequence for a planned shutdown.

The sequencer talks to the bridge through the quiesce handshake and the status port of the bridge specification
(section "Quiesce and status"), writes the log through an AXI4 write master of its own into the fabric, and is
programmed through an APB4 slave of its own.

Clock and reset
---------------

The sequencer runs on the bridge's clock, ``clk``, and is reset by the same ``rst_n``, together with the bridge and
the fabric. The release of ``rst_n`` is synchronized over two clock edges, as in the bridge. While the sequencer is in
reset, ``drain_bridge_quiesce_req``, every VALID and READY output, ``apb_pready``, ``drain_done``, ``drain_ok`` and
``drain_irq`` are low, every register holds its reset value and nothing is written to memory. A reset in the middle of
a drain ends it with no log, and the bridge accepts again after reset as the bridge specification states. The drain
count restarts at 0.

Ports
-----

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
   * - ``pwr_fail_n``
     - in
     - 1
     - Early power-fail warning from the power supply, asynchronous, low while power is failing
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1
     - APB4 control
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
   * - ``drain_bridge_quiesce_req``
     - out
     - 1
     - Quiesce request to the bridge, a register
   * - ``bridge_drain_quiesce_ack``
     - in
     - 1
     - Quiesce acknowledge from the bridge
   * - ``drain_bridge_status_host``, ``drain_bridge_status_group``
     - out
     - 2, 2
     - Status port index
   * - ``bridge_drain_status``
     - in
     - 43
     - Status port data, three cycles after the index
   * - ``log_aw*``
     - out
     - 
     - Log write address: ``awvalid``, ``awid`` (4), ``awaddr`` (52), ``awlen``, ``awsize``, ``awburst``,
       ``awuser`` (1, persistent), with ``log_awready`` in
   * - ``log_w*``
     - out
     - 
     - Log write data: ``wvalid``, ``wdata`` (512), ``wstrb`` (64), ``wlast``, with ``log_wready`` in
   * - ``log_bvalid``, ``log_bid``, ``log_bresp``
     - in
     - 1, 4, 2
     - Log write response, with ``log_bready`` out
   * - ``drain_done``
     - out
     - 1
     - The appliance may lose power
   * - ``drain_ok``
     - out
     - 1
     - Valid with ``drain_done``: the drain was clean, no error was pending and the log was written
   * - ``drain_irq``
     - out
     - 1
     - Interrupt to firmware, a level

The log port is a second write master into the fabric. Its ordering and its rule for B on persistent writes are those
of the bridge's memory port. ``log_bready`` rises at the third rising edge of ``clk`` after ``rst_n`` rises, before
which no READY output is high, and is then high until the next reset.

Sequence
--------

A drain passes through the states below, shown in DRAIN_STATE.STATE.

.. list-table::
   :header-rows: 1
   :widths: 15 10 75

   * - State
     - Code
     - Action
   * - IDLE
     - 0
     - Waits for a trigger
   * - QUIESCE
     - 1
     - Request high, waits for the acknowledge or the end of DRAIN_LIMIT
   * - GATHER
     - 2
     - Reads the 16 status entries of the bridge
   * - LOG
     - 3
     - Writes the log and waits for its B or the end of LOG_LIMIT
   * - DONE
     - 4
     - ``drain_done`` high, waits for RELEASE
   * - RELEASE
     - 5
     - Request low, waits for the acknowledge to fall

Trigger
~~~~~~~

In IDLE, a cycle c is a trigger when the filtered warning is high in c and DRAIN_CTRL.PF_EN is set, or when a write of
DRAIN_CMD with START set completes in c. If both hold, both are causes of the drain. At the trigger the sequencer takes
DRAIN_CTRL.LOG_EN, DRAIN_LIMIT, LOG_LIMIT, DRAIN_LOG_ADDR and DRAIN_LOG_ID as they are at the end of cycle c,
increments DRAIN_COUNT and enters QUIESCE. The request is high from cycle c+1, which is called t0 below. A filtered
warning with PF_EN set that arrives later, before DONE, adds the power-fail cause. The causes in the log are those
known at the end of GATHER, and DRAIN_STATE shows the causes known so far.

Because the trigger is a level sampled in IDLE, a warning that passes the filter while a drain is running, or between
a RELEASE and IDLE, starts a new drain in the first IDLE cycle. For the same reason a write that sets PF_EN while the
filtered warning is high starts a drain in the next cycle, although PF_IGNORED was set when the warning rose.

Quiesce
~~~~~~~

The sequencer holds the request high from t0. The drain is clean if the acknowledge is high in some cycle t0+k with k
smaller than DRAIN_LIMIT, and QUIESCE ends in that cycle. Otherwise QUIESCE ends in cycle t0+DRAIN_LIMIT, the drain is
not clean and DRAIN_STATUS.TIMEOUT is set. The request stays high in both cases. The acknowledge time is k, or
0xFFFFFFFF after a timeout, and the quiesce time is the number of cycles from t0 to the cycle in which QUIESCE ends.
An acknowledge that arrives after a timeout does not make the drain clean. A DRAIN_LIMIT of 0 times out at once.

Gather
~~~~~~

GATHER starts in the cycle after QUIESCE ends. It presents the 16 entries in order, entry i being host i/4 and group
i%4, one per cycle, and takes each entry three cycles later, so it lasts 19 cycles. The status index has no meaning
in the other cycles. QUIESCE ends in t0 at the earliest, so GATHER presents its first entry no earlier than t0+1, the
drain point, and a write accepted in cycle t0 is seen in the log as busy or as trackers in use even with a DRAIN_LIMIT
of 0. After a timeout the bridge may still be changing, and each entry is then the state at the time it was read.
In the reduced build with two hosts and two groups, GATHER lasts 7 cycles and the log keeps the positions of the
full build, with the missing hosts and groups reading 0.

Log
~~~

If logging was enabled at the trigger, LOG starts in the cycle after GATHER ends. The burst is offered in the first
LOG cycle, with ``log_awvalid`` and ``log_wvalid`` rising together, unless an earlier burst still waits for its AW or
W handshake, or an earlier burst with the same AWID still waits for its B. It is then offered in the cycle after the
last of these ends. The two beats follow on W as one INCR burst, the second offered in the cycle after the first is
accepted:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - ``awaddr``
     - DRAIN_LOG_ADDR with bits 6:0 zero
   * - ``awlen``, ``awsize``, ``awburst``
     - 1, 6 (64 bytes), INCR
   * - ``awuser``
     - 1, persistent
   * - ``awid``
     - DRAIN_COUNT[3:0] of this drain
   * - ``wstrb``
     - All ones on both beats, ``wlast`` on the second

The write completes with the first B whose BID equals the AWID after the burst's AW and last W have been accepted.
OKAY completes the log. SLVERR or DECERR, or any other response, sets DRAIN_STATUS.LOG_ERR. If no such B has arrived
in the LOG_LIMIT cycles counted from the first LOG cycle, DRAIN_STATUS.LOG_TIMEOUT is set. The waits for an earlier
burst count in LOG_LIMIT. A wait that ends in the last counted cycle lets the burst be offered in the expiry cycle,
after which it completes in DONE, and a burst that has not been offered by then is never offered. LOG ends in
the cycle the B arrives or at that expiry. A B that arrives later, or any other B, is taken and dropped. The AW and W
transfers of a burst are never withdrawn once offered, and the beats keep their data, so after a timeout they may
still complete in DONE or later. The sequencer keeps one bit per AWID for a burst whose B is still owed, so that a B
held for 16 drains is never taken as a later drain's.

If logging was disabled at the trigger, no burst is written and DONE follows GATHER.

Done and release
~~~~~~~~~~~~~~~~

DONE starts in the cycle after LOG ends, or after GATHER ends when logging is disabled. ``drain_done`` is high from
its first cycle, with ``drain_ok`` high if the drain was clean, no entry showed ``error_pending`` in GATHER, and the log
completed with OKAY or logging was disabled. DRAIN_STATUS.DONE is set in the first DONE cycle. The request stays high.

A write of DRAIN_CMD with RELEASE set that completes in cycle c while the state is DONE is accepted unless the
filtered warning is high in c with PF_EN set. The request, ``drain_done`` and ``drain_ok`` are low from cycle c+1 and
the state is RELEASE. RELEASE lasts until the acknowledge is low, and the state is IDLE from the cycle after the first
cycle in which the acknowledge is low. A warning that clears during a drain does not stop it. Only RELEASE ends it.

Measured times
~~~~~~~~~~~~~~

The acknowledge time and the quiesce time are defined in `Quiesce`_ and held in DRAIN_ACK_TIME and the log. The done
time, held in DRAIN_DONE_TIME, is the number of cycles from t0 to the first DONE cycle. DRAIN_COUNT shows the new
count from t0, DRAIN_ACK_TIME its new value from the first GATHER cycle and DRAIN_DONE_TIME from the first DONE cycle.
Every time fits in 32 bits, because DRAIN_LIMIT and LOG_LIMIT are 24 bits.

Power-fail warning
------------------

``pwr_fail_n`` passes a two-stage synchronizer. A low level that ``pwr_fail_n`` holds at the rising edges that end
cycles n to n+N-1 is the synchronized warning in cycles n+2 to n+N+1. The filter counts consecutive cycles of
synchronized warning. The filtered warning rises in the cycle after the synchronized warning has been high for F
consecutive cycles, where F is DRAIN_FILTER (a value of 0 acts as 1), and falls in the cycle after the synchronized
warning falls. Once high, it stays high until then, whatever is written to DRAIN_FILTER. A glitch is a synchronized
warning that falls while the filtered warning is low. DRAIN_GLITCH_COUNT counts it, saturating at 0xFFFF, and
DRAIN_STATUS.GLITCH is set. A filtered warning that rises while PF_EN is clear sets DRAIN_STATUS.PF_IGNORED, in any
state, and starts no drain.

Registers
---------

The APB slave follows the conventions of the bridge's management file. A write completes in its first access cycle and
a read in its second, with PREADY low in between. A read returns the register as it is in its first access cycle. A write must set all four bits of ``apb_pstrb``. An address that is
not 4-byte aligned or names no register, and a write with other strobes, get PSLVERR and have no effect. A write to a
read-only register is ignored without error, and a write-only register reads as 0. Bits not listed read 0 and ignore
writes.

.. list-table::
   :header-rows: 1
   :widths: 8 20 8 12 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - DRAIN_ID
     - RO
     - 0x47444401
     - Block identifier
   * - 0x04
     - DRAIN_CTRL
     - RW
     - 0
     - [0] PF_EN: a filtered warning starts a drain. [1] LOG_EN: the drain writes its log.
   * - 0x08
     - DRAIN_CMD
     - WO
     - 
     - [0] START, [1] RELEASE
   * - 0x0C
     - DRAIN_STATUS
     - W1C
     - 0
     - [0] DONE, [1] TIMEOUT, [2] LOG_ERR, [3] LOG_TIMEOUT, [4] PF_IGNORED, [5] GLITCH
   * - 0x10
     - DRAIN_IRQ_EN
     - RW
     - 0
     - Enables of the DRAIN_STATUS bits, same positions
   * - 0x14
     - DRAIN_STATE
     - RO
     - 0
     - [2:0] STATE, [4] request, [5] acknowledge (the ``bridge_drain_quiesce_ack`` input in the read's first access
       cycle), [6] ``drain_done``, [7] ``drain_ok``, [8] filtered warning, [9] synchronized warning, [12] power-fail
       cause, [13] START cause, [14] clean. The causes and clean bit belong to the current drain, or to the last one in
       IDLE, and are 0 before the first.
   * - 0x18
     - DRAIN_FILTER
     - RW
     - 16
     - [15:0] filter length in cycles
   * - 0x1C
     - DRAIN_LIMIT
     - RW
     - 0x100000
     - [23:0] quiesce limit in cycles
   * - 0x20
     - LOG_LIMIT
     - RW
     - 0x100000
     - [23:0] log B limit in cycles
   * - 0x24
     - DRAIN_LOG_ADDR_LO
     - RW
     - 0
     - [31:7] log address bits 31:7
   * - 0x28
     - DRAIN_LOG_ADDR_HI
     - RW
     - 0
     - [19:0] log address bits 51:32
   * - 0x2C
     - DRAIN_LOG_ID
     - RW
     - 0
     - [31:0] identifier copied into the log
   * - 0x30
     - DRAIN_COUNT
     - RO
     - 0
     - [15:0] drains since reset, wrapping
   * - 0x34
     - DRAIN_ACK_TIME
     - RO
     - 0
     - Acknowledge time of the last drain
   * - 0x38
     - DRAIN_DONE_TIME
     - RO
     - 0
     - Done time of the last drain
   * - 0x3C
     - DRAIN_GLITCH_COUNT
     - RO
     - 0
     - [15:0] glitches since reset

DRAIN_CTRL, DRAIN_FILTER, DRAIN_LIMIT, LOG_LIMIT, DRAIN_LOG_ADDR_LO, DRAIN_LOG_ADDR_HI and DRAIN_LOG_ID are the
configuration. A write to one of them gets PSLVERR and has no effect unless the state is IDLE and no trigger falls in
the same cycle. DRAIN_IRQ_EN and DRAIN_STATUS can be written at any time.

A DRAIN_CMD write with both bits set gets PSLVERR and has no effect, and one with neither bit set has no effect. START
gets PSLVERR unless the state is IDLE. RELEASE gets PSLVERR unless the state is DONE and the filtered warning is low or
PF_EN is clear.

An event sets its DRAIN_STATUS bit at the end of the cycle in which it occurs, so the bit reads 1 from the next
cycle. TIMEOUT occurs in the cycle in which QUIESCE ends, LOG_ERR in the cycle of the B, LOG_TIMEOUT at the expiry,
DONE in the first DONE cycle, GLITCH in the first cycle in which the synchronized warning is low again, and
PF_IGNORED in the first cycle of the filtered warning. ``drain_irq`` is high in the cycle after a DRAIN_STATUS bit and
its enable are both set, and low in the cycle after none is. DRAIN_STATE.clean is 0 from t0 until QUIESCE ends.

Drain log
---------

The log is 128 bytes at DRAIN_LOG_ADDR, written as two 512-bit beats. Word w of a beat occupies bits 32w+31 to 32w,
so it lies at byte offset 4w of its 64 bytes. In the bit lists below, bit h*4+g belongs to host h and group g, and
the values are those read in GATHER.

.. list-table:: Beat 0
   :header-rows: 1
   :widths: 10 90

   * - Word
     - Contents
   * - 0
     - Signature 0x47444C47
   * - 1
     - DRAIN_LOG_ID at the trigger
   * - 2
     - [15:0] drain count of this drain
   * - 3
     - [0] power-fail cause, [1] START cause, [4] clean, [5] timeout, [6] protected: clean and no error pending
   * - 4
     - Acknowledge time, 0xFFFFFFFF after a timeout
   * - 5
     - Quiesce time
   * - 6
     - [15:0] ``last_error`` of each host and group, [31:16] ``error_pending`` of each host and group
   * - 7
     - Write trackers in use, byte h for host h, as read in the host's last entry (h*4+3)
   * - 8
     - [3:0] ``busy`` of each host, as read in the host's last entry
   * - 9 to 15
     - 0

Word h*4+g of beat 1 holds the GRP_SEQ value of host h and group g: the last assigned sequence in bits 15:0 and the
last completed in bits 31:16.

The result of the log write itself cannot be in the log, so ``drain_ok`` can be low while word 3 shows the drain
protected. Software that finds a log after power returns checks the signature and that DRAIN_LOG_ID is the value it
wrote in the boot that ended. The drain count restarts at reset, so firmware must write a new DRAIN_LOG_ID at every
boot before it sets PF_EN.

What the log promises
~~~~~~~~~~~~~~~~~~~~~

After a clean drain, every persistent host write that the bridge accepted before the drain point and that received an
OKAY memory B is in the protected image. Every flush up to the logged completed sequence of a group has completed, the
last one with the logged status, so a success there covers every earlier persistent write of the group. An
``error_pending`` bit means that some persistent write of the group was lost and no host has cleared the error since.
After a timeout the same holds for what the log shows, and a host whose ``busy`` bit or tracker count is not zero may
have lost writes that no flush covers.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - RELEASE in the cycle in which the filtered warning is high with PF_EN set
     - PSLVERR. The drain stays in DONE.
   * - RELEASE accepted, then the filtered warning rises before IDLE is reached
     - The release completes, and a new drain is triggered in the first IDLE cycle.
   * - START in the cycle in which the filtered warning is high with PF_EN set, in IDLE
     - One drain with both causes. START gets OKAY.
   * - Configuration write in the cycle of a trigger
     - The trigger wins. The write gets PSLVERR and has no effect, and the drain takes the old values.
   * - Host AW or AR handshake in the cycle in which the request rises
     - The transfer is accepted before the drain point and drained as usual (bridge specification, section
       "Quiesce").
   * - DRAIN_STATUS bit set by the sequencer and written with 1 in one cycle
     - Set wins.
   * - Filtered warning rising with PF_EN set while a drain runs
     - The power-fail cause is added if the state is before DONE. In DONE it only holds off RELEASE.
   * - Acknowledge rising in the cycle in which DRAIN_LIMIT runs out
     - The acknowledge is seen in cycle t0+k only for k below DRAIN_LIMIT, so the drain times out.
   * - Log B in the cycle in which LOG_LIMIT runs out
     - Counted as in time only in the LOG_LIMIT cycles from the first LOG cycle, so at expiry it is dropped and
       LOG_TIMEOUT is set.

Errors and special cases
------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Behaviour
   * - Warning shorter than DRAIN_FILTER cycles
     - No drain. DRAIN_GLITCH_COUNT counts it and GLITCH is set.
   * - Warning while PF_EN is clear
     - No drain. PF_IGNORED is set.
   * - A host keeps RREADY low with its read trackers full and writes behind a waiting read
     - The quiesce times out, and the log shows that host's ``busy`` bit. The other hosts' writes are protected.
   * - A host AW accepted whose W beats never come, or a B held by the fabric
     - The quiesce times out, and the log shows the host's trackers in use or its ``busy`` bit.
   * - A memory B error or a link-down drop before or during the drain
     - The group's ``error_pending`` bit is set in the log and ``drain_ok`` is low, until a host clears GRP_ERR and a
       later flush of the group completes.
   * - Link-down of a host during the quiesce
     - Its unfinished writes are dropped as usual and the quiesce can still be acknowledged.
   * - Logging disabled
     - No burst, and DONE follows GATHER.
   * - Log B with SLVERR or DECERR, or none within LOG_LIMIT
     - LOG_ERR or LOG_TIMEOUT, ``drain_ok`` low, and DONE follows.
   * - Reset during a drain
     - Everything resets together. A log written earlier stays in memory as it was.

Budgets
-------

With 256 write trackers of 256 bytes in flight the bridge has at most 64 KiB to write, which the memory port takes in
1.9 us, and the last B follows within 800 ns. A drain under full write load therefore acknowledges in about 3 us, plus
the time the hosts take to finish the W beats of bursts already accepted. GATHER adds 19 cycles and the log one B
latency. No drain time is specified, and the measured figures are given in the README with the test that measures
them. DRAIN_LIMIT and LOG_LIMIT reach 2^24 - 1 cycles, about 31 ms.

Software use
------------

At every boot, firmware writes DRAIN_LOG_ID with a value it has not used before, DRAIN_LOG_ADDR, DRAIN_FILTER,
DRAIN_LIMIT and LOG_LIMIT, then DRAIN_CTRL with LOG_EN and PF_EN set. For a planned shutdown it writes START and waits
for DONE. After a drain that did not lose power, it writes RELEASE once the filtered warning has cleared, and the hosts
are accepted again.
