Glendive-NTB top-level test plan
================================

The top-level tests run the whole block in one C++ harness, built with Verilator or with the simulator's
Verilator-compatible mode (see the tools folder). Four host models drive the inbound
slaves, four host memories answer on the outbound masters, a fabric model serves the memory port behind the
mirroring engine, a link controller with its partner appliance serves the mirror link, and an APB model programs the
management file. Monitors on every channel check the AXI handshake rules and pass every completed
transfer to the reference model, which predicts memory images, records, faults and responses from the interface
specification. A scoreboard in the harness checks the invariants of the block on its own, without the model.

Testbench
---------

.. list-table:: Harness components
   :header-rows: 1
   :widths: 25 75

   * - Component
     - Behaviour
   * - Host model (one per host)
     - AXI master on ``hin_*``. Issues AW and AR in program order at up to one per cycle, so the stream order is the
       program order. W beats may run ahead of their AW and follow each other with no gap. BREADY, RREADY and the
       gaps between requests are random with probabilities set by the test. BAR 0 register accesses use the lane of
       AxADDR[4:2]. A test can have a read presented together with the write ahead of it, so that both can be
       handshaken in one cycle with the AW first in the stream.
   * - Host memory (one per host)
     - AXI slave on ``hout_*``. Random AWREADY, WREADY and ARREADY, B and R after a short random delay, optional
       error responses. Every completed write is logged with its bytes and compared with the records and MSI-X
       messages that the host may receive.
   * - Fabric
     - AXI slave on ``mem_*``. B returns a uniform 160 to 426 cycles (300 to 800 ns) after the last W beat unless the
       test sets other bounds, in order per ID. R data returns after a random latency, interleaved and out of order
       across IDs. SLVERR can be injected on B and on R beats. A test can hold B of selected writes. Written data
       enters the memory at its B whatever the response, and the data of a persistent write with OKAY enters the
       protected image at the same time.
   * - Power-fail snapshot
     - At random cycles the protected image (persistent writes whose B has been sent) is checked against every
       success status seen so far.
   * - APB model
     - APB4 requester with all strobes set and an optional gap between transfers.
   * - Firmware model
     - AXI master on ``fw_*``, idle unless a test uses it.
   * - Testbench top
     - ``gdv_tb_top`` joins the bridge, the drain sequencer and the mirroring engine. It keeps every port of the
       bridge under its own name, except the memory port, which goes through the engine. The engine's fabric side is
       ``mem_*``, so the fabric model sees it in place of the bridge. The bridge's own memory port is shown as
       ``bmem_*`` outputs, and the quiesce request and acknowledge as outputs, all of which the harness only watches.
   * - Bridge memory port
     - The scoreboard and the reference model of the bridge take the bursts, the B responses and the reads on
       ``bmem_*``, which is what the bridge sent and the response it got. With mirroring on, that B can differ from
       the fabric's.
   * - Link controller
     - AXI write slave on ``link_*`` (64-bit address) that drives ``mirror_link_up``, high from reset. It keeps same-ID
       order and answers every burst once, a uniform 160 to 426 cycles after its last W beat unless the test sets
       other bounds, with random AWREADY and WREADY. A test can hold B of one ID or of every ID from a given cycle
       until it releases them, fail or hold selected bursts, and drop and raise the link. A burst not answered when
       the link drops, or taken while it is down, gets SLVERR 8 to 40 cycles after its last W beat or the drop,
       whichever is later. Bits 63:52 of every link address must equal the MIRROR_BASE that the test set, and AWUSER
       must be set.
   * - Partner image
     - Bytes of every OKAY link burst at its B, at the address with bits 63:52 cleared, so that it compares with the
       fabric's protected image. A global reset clears the controller's outstanding bursts and keeps the image. A copy
       is taken with the fabric's power-fail snapshot.
   * - Mirror APB
     - A third APB requester on the engine's ``mirror_apb_*`` port, with ``mirror_irq`` watched as a level.
   * - Power supply
     - Drives ``pwr_fail_n`` between clock edges, with warnings and pulses of a given number of cycles, including
       pulses that no clock edge sees.
   * - Power controller and sequencer APB
     - Watches ``drain_done``, ``drain_ok`` and ``drain_irq``. A second APB requester programs the sequencer.
   * - Log port
     - The fabric takes the sequencer's ``log_*`` master as a second write port with its own IDs, the same B rule for
       persistent writes, B latency, error injection and held B, and takes a power-fail snapshot in the first cycle
       of ``drain_done``.
   * - Monitors
     - VALID held until READY and a stable payload while waiting, on every channel that the block drives. No VALID
       or READY output while ``rst_n`` is low. WLAST and RLAST on the beat that AxLEN gives. No B or R without an
       outstanding request of that ID. Memory bursts are INCR with 64-byte beats and never cross 4 KiB. The same
       rules hold on both sides of the mirroring engine, on the link port and on the engine's APB, and link BREADY is
       high from the first cycle out of reset.

Every random choice comes from the seed given with ``+seed=N``. The flops start from random values
(``+verilator+rand+reset+2``), and assertions in the bound checkers are on.

Scoreboard checks
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Invariant
     - Check
   * - Writes reach memory in acceptance order, none lost or duplicated
     - Each accepted write is translated by an independent window lookup, split at 256-byte boundaries and queued per
       host. Every memory write must equal the head of one host's queue in address, beat count, strobed bytes,
       AWUSER and AWID. At the end every queue is empty, and every byte of memory holds the last value its host wrote.
       At a link-down, writes whose last W beat is not yet accepted leave the queue and count as failed.
   * - No access outside a window
     - A memory write or read that matches no accepted host request fails the test. Refused accesses must get
       SLVERR and never reach memory.
   * - Success means protected
     - A record or FLUSH_SYNC with success status for sequence n requires memory B with OKAY for every persistent
       write that the host sent to the group before flush n. At every snapshot after that, each byte of those writes
       must be in the protected image, from that write or a later one.
   * - Each record names its own flush
     - A record closes the batch of FLUSH_REQs after the group's previous record, and its sequence must be that of
       one of them whose epoch, and every epoch before it, has all its memory B (writes dropped at a link-down or
       refused in a late lookup excepted). Flushes complete in order, so only a full wrap of 65,536 completed flushes
       with no record between them could match twice, and such a record fails the test. The tag must be that flush's
       tag.
   * - No host sees another host's record or fault
     - A write on a host's outbound master must be one of its own records (address, AWID 0x100, host field), its
       own messages (address and data of its own vector, AWID 0x101) or a firmware write sent to it. Fault records
       are read back only by the host that caused them.
   * - Late miss after WIN_CLR_EN
     - A request accepted before WIN_CLR_EN of its window that never reached memory may end as a miss. It must then
       get SLVERR (zero data for a read), and it leaves every expectation and counts in no epoch.
   * - Reads return the stream's data
     - A read returns, for every byte, the value of the last write of the same host accepted before it, or the
       fabric's initial value. Tests never write bytes that a read in flight covers.
   * - Nothing left outstanding
     - At the end every port is idle, the link port included, and a final register read of each host is answered.
       The hang check also fails a test whose link holds bursts with no B for the same number of cycles.

Running and debugging
---------------------

``make -f dv/dv.mk top-test`` builds the harness in ``build/harness`` and runs ``dv/tests/cases/regression.list``
eight at a time, with a log per run in ``build/harness/logs``. ``TOP_VERILATE`` names the build command
(Verilator by default), and with ``RESULTS`` set the result lines are also written to ``$(RESULTS)/top.txt``. One run is started as
``build/harness/obj/Vgdv_top +test=<name> +seed=<n> +verilator+rand+reset+2 +verilator+seed+<n>``, and ``+list``
prints the test names. Three more plusargs help with a failing seed.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Plusarg
     - Effect
   * - ``+trace_ports``
     - Prints every handshake on every port, one line each, with its cycle
   * - ``+no_model``
     - Runs without the reference model, so that only the harness scoreboard judges
   * - ``+assert_off``
     - Turns off the assertions of the bound checkers

Tests
-----

Every test prints exactly one line, ``PASS <name> seed=<n>`` or ``FAIL <name> seed=<n>: <reason>``, and performance
tests print their figure on the line before it. The run ends with ``<n> passed, <n> failed`` and fails if any test
failed. Tests named in ``dv/tests/known_issues.txt`` still run and are reported as XFAIL without failing the run.

.. list-table:: Directed tests
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and pass condition
   * - smoke
     - Window 0 of host 0 set up over APB and read back, ID read over BAR 0, one 64-byte write and its read back.
   * - flush_record
     - A 4 KiB copy into window 1 of host 0 as sixteen 256-byte writes, FLUSH_REQ with group 1 and tag 0x2A. The record
       carries success and sequence 1 and is followed by the group 1 message. An empty flush behind it gets sequence
       2, and GRP_SEQ then reads 2 and 2.
   * - flush_sync
     - Writes to group 2 of host 1, then FLUSH_SYNC returns sequence 1 with success. FLUSH_REQ and FLUSH_SYNC share the
       sequence, and a FLUSH_SYNC of an idle group returns at once.
   * - hazard
     - Host 0 alone, so that its requests meet the ordering point back to back: a write and a read of the same line,
       two overlapping writes and a read, a flush with a write between it and the next flush, a write followed by
       FLUSH_SYNC, a write with two flushes (the second one empty), and a write with six flushes so that the fifth
       waits for a free epoch. Reads return the new data, no success covers a write without its B, and with
       GRP_COALESCE 0 every flush gets its own record.
   * - faults
     - One refused access of each cause on host 2 (miss, permission, unsupported burst, register strobes, undefined
       register, 4 KiB crossing). Each gets SLVERR, FAULT_HEAD0 to 3 return the records in order, FAULT_POP empties the
       queue, FAULT_CNT counts them, and the other hosts see no record.
   * - doorbell
     - Host 0 writes 4 KiB and then rings host 1 with DB_SET. Host 1 polls DB, then reads the data through a window
       onto host 0's memory and must see all of it. The doorbell message reaches host 1, and DB_CLR clears the bit.
       Scratchpads written by a host are read over APB, and the reverse.
   * - window_reprogram
     - Aligned and split writes, reads held behind them and plain reads through window 3 of host 2, enough to fill
       the stream so that the last requests still wait in the lookup. A WIN_XLAT write to the enabled window gets
       PSLVERR. Firmware then writes WIN_CLR_EN and polls WIN_BUSY, which must be seen set and must clear. A request
       whose lookup ended after WIN_CLR_EN may be refused as a miss (SLVERR and a fault record), and every other one
       must have finished when WIN_BUSY reads clear: its writes have their memory B, and its reads return within 64
       cycles. An access while the window is disabled is refused. WIN_BASE, WIN_SIZE, WIN_XLAT and WIN_ATTR are then
       written and WIN_SET_EN, and a split write and a read through the window use the new translation.
   * - group_error
     - Writes to pages 0 and 2 of group 0 fail on memory B. Flush 1 reports error and sets GRP_ERR. A clear with no
       flush pending takes effect at once, so flush 2 succeeds. A clear recorded while flush 3 waits for its failing
       write leaves flush 3 in error, and flush 4 also reports error because that write failed after the clear was
       recorded. In group 1, a failing write is followed by two flushes. The second flush closes an empty epoch that
       drains first, and both report error.
   * - msix_pending
     - Group 2 of host 3 with its vector masked. The flush record goes out, no message follows and MSIX_PBA bit 2 is
       set. Unmasking the vector sends the message and clears the bit.
   * - link_down
     - Host 1 streams writes and reads behind a flush while the other hosts run random traffic. The link of host 1
       falls in the middle of a persistent W burst whose AW was accepted, for 40 to 79 cycles. Writes complete before the fall reach memory with OKAY,
       the cut burst and everything accepted during the link-down get SLVERR and never reach memory, and reads in
       flight may end in SLVERR. After the rise the host register file is back to reset values and the windows are
       kept. The cut burst gets SLVERR, and the first flush of the new driver, which covers it, reports error even after
       a GRP_ERR clear. The next one succeeds. The other hosts are unaffected.
   * - outbound
     - Outbound window 1 of host 2 maps 64 KiB of firmware space. A 256-byte firmware write lands on host 2's master
       translated and with the firmware ID, and reads back unchanged. A write outside every window gets SLVERR and
       sets OUT_MISS with its address. A host SLVERR is returned to firmware, clears the OUT_EN bit and sets OUT_FAULT.
   * - reset_midtraffic
     - Random traffic on all hosts, ``rst_n`` low for 5 to 14 cycles in the middle of it. No VALID or READY while in
       reset. In the first cycle after the release, host 0 presents a write (refused, as the windows are disabled
       again), the other hosts a register read and firmware an APB read. All are answered, and traffic with flushes
       runs to completion after the windows are set up again.
   * - same_line
     - Host 0 alone with memory B after 2 to 24 cycles, so that retires fall in the cycles of new requests. 400 rounds
       on four lines: a write and a read of the line back to back, two overlapping writes and a read, and eight
       writes and a read. Every read returns the newest data and none hangs.
   * - flush_write_order
     - FLUSH_REQ, a write and FLUSH_REQ back to back, eight times, with memory B after 300 to 400 cycles. The second
       flush succeeds and its record follows the write's memory B. Then a write and a DB_SET to host 1 back to back,
       four times. Host 1 polls DB, sees the bit only after the write's memory B, and reads the new data through a
       window onto host 0's memory. Snapshots are taken at random cycles.
   * - error_after_clear
     - Flushes 1 to 3 succeed and flush 4 covers a failed write. Flush 5 waits for a held write, a GRP_ERR clear is
       recorded with sequence 6, write X fails in epoch 6, and FLUSH_REQ 6 and FLUSH_SYNC 7 follow. Flushes 5 and 6 and
       the FLUSH_SYNC report error, and GRP_ERR still reads 1. A clear with nothing pending then lets flush 8 succeed.
   * - nonpersistent_flush
     - Window 4 of host 0 is in group 0 without the persistent bit. Six rounds of a persistent write, a non-persistent
       write with its memory B held and a flush. Each flush succeeds while the non-persistent B is still held. A
       memory error on a non-persistent write then sets MEM_ERR and MEM_ERR_CNT but not GRP_ERR, and the next flush
       succeeds. Snapshots are taken at random cycles.
   * - link_cut_split
     - A 256-byte write of host 1 at offset 0xC0 with slow W beats. The link falls after its fourth beat for 20
       cycles. The write gets SLVERR and no byte of it reaches memory. WIN_BUSY of the window clears after
       WIN_CLR_EN, so the drop has left the count. The first flush after the link comes back reports error, and the
       next one succeeds.
   * - msix_mask_late
     - A firmware burst holds host 2's outbound master. A flush of group 0 completes behind it, then vector 0 is
       masked and read back. Once the master is free the record goes out without a message and MSIX_PBA bit 0 is
       set. Unmasking sends the message and clears the bit.
   * - held_read_trackers
     - Hosts 1 to 3 stream 256-byte reads. Host 0 writes line X with its memory B held for 3,000 cycles, reads X and
       then issues 96 more 256-byte reads with the same ID. The read of X waits for the B, and every read then
       completes.
   * - link_short_drop
     - Write A of host 1 is in memory with its B held. Writes D1 to D3 are accepted with slow W beats, and the link
       falls for 3 cycles. A new write E to group 1 follows, with its B due right after A's. D1 to D3 get SLVERR, the
       flush of group 0 reports error, the flush of group 1 succeeds after E's B, and E is in memory.
   * - record_move
     - Host 0 writes group 1 with its B held, then DB_SET to host 1, a new GRP_RECORD_LO for group 0 and FLUSH_REQ of
       group 0. The record arrives at the new address while the B is still held and DB of host 1 still reads 0. After
       the release DB reads 0x80.
   * - link_stale_ops
     - Host 2 has four flushes pending on a held write, a fifth FLUSH_REQ waiting, and register writes behind it
       (GRP_RECORD_LO, SPAD, DB_SET to host 3, DB_MASK_CLR). The link falls for 10 cycles, the new driver programs
       the group, and the write's B is released. GRP_SEQ reaches 5 and 5 with no record or message, none of the old
       register writes has an effect, and the next flush gets sequence 6 with its record at the new address.
   * - reset_values
     - Every host register of all hosts and every management register are read after reset and compared with the
       values of the software header ``gdv_ntb_regs.h`` (write-only registers read 0, FLUSH_SYNC is not read). Host 1
       then writes group, MSI-X and doorbell registers and a scratchpad, and after a link-down its register file
       reads its reset values again while the scratchpad keeps its value.
   * - trackers_at_limits
     - Host 0 writes 160 blocks of 256 bytes with its memory B held while hosts 1 to 3 write 64 blocks each. Host 0
       holds exactly 128 writes at memory and the other hosts finish. With every B held, host 1 alone stops at 96,
       which leaves the reserves of hosts 2 and 3 free, and once they write, every host holds at least 16 and all 256
       trackers are in use. Host 1 then drains while host 0 stays at 128. With memory read data delayed by 8,000
       cycles, 256-byte reads at offset 0xC0 (two segments each) take 64 read trackers for host 0, at most 48 for
       host 1 and at least 8 each for hosts 2 and 3, 128 in all. Every request completes and every flush succeeds.
   * - held_reads_full
     - Every host writes 16 blocks with all memory B held, then reads 40 of their lines with one ID and 8 other lines
       with a second ID, more held reads than there are read trackers. No memory read leaves while the B are held,
       and the 32 further reads wait. After the release every read returns the new data, those with one ID in order.
   * - counters_max
     - Host 0 writes one 64-byte line 144 times into one epoch of group 0 with every B held, then reads the line and
       flushes. Exactly 128 writes reach memory. Host 1 then writes one line of group 3 120 times, reads it and
       issues FLUSH_SYNC, holding at most 96 trackers. Nothing completes before the release, and afterwards the reads
       return the last data and both flushes succeed. The same follows with 136 writes of one 256-byte block into
       group 1, closed by FLUSH_SYNC, and a read of each line. Lone reads of the lines then complete within 2,000
       cycles, so no line count is left over.
   * - sequence_wrap
     - Group 1 of host 0, with GRP_COALESCE 48 and its vector masked, gets 65,538 flushes, so its 16-bit sequence
       wraps once. Writes are placed every 4,096 flushes and around the wrap, where FLUSH_SYNC takes sequences 0xFFFF
       and 0x0001. Every record carries success and the tag and sequence of the last flush of its batch, in order
       across the wrap, each FLUSH_SYNC returns its own sequence, and GRP_SEQ ends at 2 and 2. The scoreboard and
       the reference model see every flush and record. The scoreboard counts the flushes of each group without a
       wrap and matches a record to the first FLUSH_REQ after the previous record whose count has the record's
       sequence as its low 16 bits.
   * - window_disable_midburst
     - Host 2 reads 256 bytes through window 3 with RREADY mostly low, and writes 256 bytes through it with slow W
       beats and its memory B held. WIN_CLR_EN is written once at least two W beats and one R beat have passed. Both
       bursts complete with OKAY and the old translation, WIN_BUSY reads set while the B is held, and a write and a
       read after WIN_CLR_EN are refused with fault records of cause 1. After the release WIN_BUSY clears, the data is
       at the old translation, and after WIN_SET_EN the window works again.
   * - fifth_flush
     - Host 0 has four flushes of group 1 pending: flush 1 behind held write W1, flush 2 behind held write W2 that
       fails, an empty flush 3 and flush 4 behind one more write. A fifth FLUSH_REQ follows, then a write to group 2,
       a SPAD read and a memory read. Hosts 1 to 3 complete 150 random requests each meanwhile, while nothing behind
       the fifth flush completes or reaches memory. Releasing W1 completes flush 1 with success and lets the later
       requests go. Releasing W2 completes flushes 2 to 5 in order with error, and after a GRP_ERR clear flush 6
       succeeds.
   * - link_down_each
     - All hosts stream persistent writes and reads. The link of each host in turn falls alone in the middle of a
       write burst, and the host waits until everything it had in flight is answered. In the cycle after the rise
       cycle it presents a HOST_INFO read and a write, which complete normally. The cut burst gets SLVERR and counts
       as dropped, the register file is at its reset values and the windows are kept. Once the memory writes of the
       host have drained, its first flush after a GRP_ERR clear reports error and the next one succeeds, while the
       other hosts keep streaming.
   * - spad_same_cycle
     - All four hosts write SPAD[3] in one cycle on idle ports while an APB write to it is swept from 8 cycles before
       to 24 cycles after them. The ordering point takes the host writes one per cycle, so SPAD[3] ends with the
       value of one host until the APB write lands with or after the last of them, and with the APB value from then
       on, with a single switch. The landing of a free host write, and of one queued behind a memory write with its B
       held and 0, 1 or 2 scratchpad writes, is then measured against APB. The fabric releases a held B early by
       the mirroring engine's B latency, measured once on a quiet port, so that the bridge sees it in the planned
       cycle. Three hosts held that way and released in
       consecutive cycles, and a fourth issued freely, land in one cycle together with APB (five sources), in three
       assignments of the roles. Every host and APB must read the value of the last write to land, with host 0, 1,
       2, 3 and APB applied in that order within one cycle, and five scratchpads written in that cycle each keep
       their own value.
   * - doorbell_set_clear
     - The same landing measurement lines up a DB_SET of host 2 to host 1 and a DB_CLR of host 1 on the same bits,
       a held DB_SET against a free DB_CLR and a held DB_CLR against a free DB_SET, each swept over nine offsets
       around the cycle in which both land. DB must read set when the set lands in the same cycle as the clear or
       later. With the bits unmasked in DB_MASK every step sends exactly one doorbell message. With them masked none
       is sent, and DB_MASK_CLR then sends one only if DB reads set. Three peers ring host 1 in the cycle in which it
       clears every bit, and all their bits stay set. With the doorbell vector masked, the message waits as
       MSIX_PBA bit 4 and is sent at the unmask.
   * - reg_queue_full
     - Host 0 has four writes with their memory B held, then four peer-visible writes (SPAD[0] twice, DB_SET to hosts
       1 and 2) that fill its register queue. Its later writes and reads, a flush of an idle group, and the traffic
       and scratchpad writes of hosts 1 to 3 complete while the Bs are held, and none of the queued writes is
       visible. A fifth register write then waits at the ordering point with the queue full, and a write, a read and
       a register read of host 0 behind it wait too, while the other hosts complete writes and register reads. After
       the release APB sees SPAD[0] take its values in issue order, a host that sees its doorbell then reads the
       SPAD[0] value written before that DB_SET, the register read returns the last SPAD[0] value, the requests
       behind the fifth write complete, and no write lands a second time after DB_CLR and an APB overwrite.
   * - barrier_hold
     - Host 2 fills its cap of 128 write trackers with 64-byte writes whose memory B is held, then writes SPAD[4],
       DB_SET to host 3 and SPAD[4] again, with one more write waiting for a tracker. Exactly 128 writes reach memory
       and no register write is visible for 20,000 cycles. After the release the register writes land in order, host
       3 sees its doorbell only after the last held B, and exactly one doorbell message is sent. Two more rounds hold
       128 writes with a SPAD write and a DB_SET behind them and take the link of host 2 down for 40 cycles, with
       the Bs released during the link-down and after it. The stale register writes never take effect, and a SPAD
       write of the new driver does.
   * - out_window_readback
     - Every field of the 32 outbound windows is written over APB with random bits and read back. Bits 11:0 of
       OUT_BASE_LO and OUT_XLAT_LO and bits 31:16 of OUT_BASE_HI read 0, and OUT_SIZE reads the size written.
   * - link_down_arrived_reads
     - Host 1 holds R while twelve 64-byte reads that cross a 256-byte boundary collect their data, so that both
       segments of each have arrived. Its link then falls for 60 cycles. After the link returns the ports drain,
       WIN_BUSY of the window clears, and 160 more reads complete, which needs every read tracker back.
   * - message_over_firmware
     - Four rounds on host 2, each with the AW channel of its outbound master held, four firmware writes queued
       behind it and a doorbell from host 0 whose message is unmasked. The hold is released one cycle later each
       round. At most the firmware write already on the held channel may go out ahead of the message.
   * - outbound_interleave
     - Outbound window 0 of each host is enabled, and firmware sends 24 writes of one to four beats to the four hosts
       in turn, with every W beat after its AW and gaps between beats. Each host receives exactly its own writes with
       their firmware IDs, and firmware reads the same bytes back.
   * - link_cut_bursts
     - Four writes of host 3 to a plain window, of 96 to 256 bytes and starting at beats 0, 1, 2 and 5 of their block,
       are each cut by a 20-cycle link-down after their first W beat. Each gets SLVERR and the ports drain before the
       next one starts. WIN_BUSY of the window then clears, and full writes to the same places complete.
   * - read_slots_behind_sync
     - Host 0 issues FLUSH_SYNC of group 0 behind a persistent write whose memory B is held, then 256 single-beat
       reads with other IDs through a plain window, never more than 63 of them in flight, so that with the FLUSH_SYNC
       the host stays within its 64 read slots. Every read must be accepted and return while the FLUSH_SYNC waits,
       because a read frees its slot at its last R beat. After the release the FLUSH_SYNC returns sequence 1 with
       success. The same follows with a read held behind a write to its line with the B held, and reads of other
       lines, after which the held read returns the written data.
   * - reads_mixed_small
     - Host 0 keeps up to 80 requests queued with RREADY always high: 32-byte reads of the lower half of windows 0
       to 3, reads of ID, HOST_INFO and the scratchpads, FLUSH_SYNC of random groups, and a few 256-byte writes to
       the upper half of the windows, 8,000 requests on eight random IDs. Every read must return its own data, so
       R order per ID is checked: memory contents as never written, the register values, and for FLUSH_SYNC the
       group's next sequence with success.
   * - link_lookup_write
     - Host 1 issues four single-beat writes to its plain window 4 with every W beat withheld, which fills its W
       queue, and then a persistent write of group 1 whose AW handshake is in cycle t, so that its lookup waits. The
       link falls in t+4, the host sends all the W beats from t+6 and the link rises in t+16. Every write gets
       SLVERR and the persistent one never reaches memory. After the rise GRP_ERR[1] reads 1, and after the new
       driver writes 1 to it, FLUSH_SYNC[1] returns status 2 with the next sequence. The same follows with three
       writes ahead, so that the lookup ends before the fall.
   * - link_lookup_sync
     - Host 2 reads FLUSH_SYNC[2] of an idle group with the AR handshake in cycle t, and the link falls in t+1, t+2,
       t+3 and t+4 in turn, for 12 cycles each. The read gets SLVERR with zero data unless it was answered before the
       fall, and after each rise GRP_SEQ[2] shows both the assigned and the completed number one higher than before.
       A FLUSH_REQ accepted before a fall, with its W beat sent after it, then gets SLVERR and leaves GRP_SEQ[2]
       unchanged.
   * - link_lookup_refused
     - Host 3 fills its W queue as in link_lookup_write, then a write and a read that miss every window are accepted
       before the fall in t+4 and held in their lookup until the W beats follow in t+6. Both get SLVERR, and after
       the rise in t+16 FAULT_COUNT reads 0 and FAULT_CNT is unchanged.
   * - link_fall_handshake
     - Host 0 presents a persistent write of group 3 in the fall cycle, and in a second link-down four cycles after
       the fall, each followed by FLUSH_SYNC[3] and a read that misses every window, all handshaken before the rise.
       In a third link-down the write is handshaken in the rise cycle. Every request gets SLVERR, no write reaches
       memory, GRP_ERR[3] stays 0, GRP_SEQ[3] is unchanged, no fault record is queued or counted, and the next
       FLUSH_SYNC[3] returns the next sequence with success.
   * - window_wait_reprogram
     - Host 2 fills its W queue with five single-beat writes to window 4, the fifth waiting in its lookup, and a
       write to window 0 at offset 0x8d580 is accepted behind them. Firmware writes WIN_CLR_EN, sees WIN_BUSY bit 0
       clear, writes a WIN_XLAT of a new region and WIN_SET_EN before the host sends the W beats. The write to window
       0 gets SLVERR with a fault record of cause 1 and lands in neither region, while the five writes complete with
       OKAY. A read in its place, with the window moved once more, gets SLVERR beats with zero data and the same kind
       of record.
   * - window_pair_enable
     - Window 0 of host 3 is disabled, and a WIN_SET_EN has its access cycle at t-2 to t+3, where t is the cycle of
       an AW to window 1 and an AR to window 0 handshaken together, and then of a lone AR to window 0. The enable
       holds from the cycle after the access, so the read hits only with the access at t or before. A read that
       misses gets SLVERR with a fault record of cause 1, and the write to window 1 always completes with OKAY.
   * - fw_link_queued
     - Host 1's outbound slave holds AWREADY and ARREADY low while firmware sends three writes and three reads to
       its outbound window, the third of each with the ID of the first. The first AW and AR are presented, and 20
       cycles later the link falls for 65 cycles. The slave lets go after the rise in two rounds and during the
       link-down in two. The presented AW and AR complete with the host's OKAY and data, every queued access gets
       SLVERR with zero data after the earlier response of its ID and is never issued, and OUT_MISS stays clear.
   * - fw_link_lookup
     - Hosts 0, 2 and 3 hold 8 firmware IDs of one direction open, their slaves answering after 400 cycles. Three
       accesses with new IDs to host 1 then wait in the window lookup, and host 1's link falls 10 to 12 cycles later
       for 60 cycles. Each of the 24 waiting accesses of eight rounds (writes and reads in turn) gets SLVERR and is
       never issued on host 1's master, the held ones complete normally, and OUT_MISS stays clear.
   * - clear_behind_reg_queue
     - Host 0 sends a persistent write W1 of group 1, whose memory B is held and then fails, FLUSH_REQ, DB_SET to
       host 1, four scratchpad reads and a GRP_ERR clear. W1's B is released 150 to 210 cycles after the clear's W
       beat. Once the ports are idle, a FLUSH_SYNC of group 1 must return error, as must the flush ahead of the
       clear. Eight rounds, each ending with a clear of the idle group.
   * - clear_behind_fifth_flush
     - As clear_behind_reg_queue, with four more FLUSH_REQs of group 1 in place of the DB_SET and the reads, so that
       the clear waits behind the fifth flush. Every flush ahead of the clear and the FLUSH_SYNC report error. Four
       rounds.
   * - clear_behind_held_reads
     - As clear_behind_reg_queue, with five reads of W1's lines in place of the DB_SET and the reads, so that the
       clear waits behind a full held-read queue. The FLUSH_SYNC reports error. Four rounds.
   * - clear_error_before_w
     - W1 fails and its memory B arrives before a GRP_ERR clear that then waits behind a full register queue held
       by a plain write, and the FLUSH_SYNC after it succeeds. Then W0 holds flush n while W1 of its epoch fails
       between two clears of sequence n+1. Flush n reports error and the FLUSH_SYNC n+1 succeeds. Four rounds.

.. list-table:: Random tests
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and pass condition
   * - random_mixed
     - Four hosts, six windows each (four persistent, one per group), 1,500 requests per host: writes and reads of 1 to
       256 bytes at random alignment within a page, FLUSH_REQ and FLUSH_SYNC on random groups, refused accesses,
       random IDs, random backpressure on every channel and random coalescing times. Snapshots at random cycles.
   * - random_errors
     - As random_mixed with SLVERR on 2% of memory B and 1% of memory R beats, and GRP_ERR clears of random groups.
       A success status must still never cover a failed write.

.. list-table:: Performance tests
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Condition
     - Target
   * - perf_throughput
     - All hosts write back-to-back aligned 256-byte bursts, B after 160 to 426 cycles, measured over 200,000 cycles
       after 5,000 cycles of warm-up.
     - Memory W utilization of at least 92%
   * - perf_fairness_equal
     - As perf_throughput with DRR weights 1:1:1:1, over 100,000 cycles.
     - Each host's share of write bytes within 2 points of 25%
   * - perf_fairness_weighted
     - DRR weights 4:2:1:1, otherwise as above.
     - Shares within 2 points of 50%, 25%, 12.5% and 12.5%
   * - perf_isolation
     - Two runs with the same seed. In the second, host 0's memory B responses are held for 26,653 cycles (50 us),
       and the write bytes of hosts 1 to 3 are compared over that window.
     - Each other host loses at most 5%
   * - perf_flush_latency
     - Outbound idle, GRP_COALESCE 0. Sixteen rounds of one write and a flush, once with FLUSH_REQ and once with
       FLUSH_SYNC. The latency is taken from the B on the bridge's memory port, and the figure from the fabric's B is
       reported beside it.
     - Record AW at most 20 cycles and FLUSH_SYNC R at most 12 cycles after the covered memory B
   * - perf_unaligned
     - All hosts write back-to-back 256-byte bursts at offset 0xC0, so every write takes two segments, over 50,000
       cycles.
     - Memory W utilization reported, no target
   * - perf_reads
     - All hosts read back-to-back 256-byte bursts with up to 48 reads in flight each, RREADY always high, over 50,000
       cycles.
     - Memory R utilization reported, no target
   * - perf_reads_two
     - As perf_reads with hosts 0 and 1 only.
     - Memory R utilization reported, no target
   * - perf_read_held
     - Every host issues a request with probability 1/8 a cycle, at most 16 outstanding, on 32 blocks of 256 bytes:
       a 128-byte write half of the time, unless a read of the block is in flight, and otherwise a 64-byte read.
       The share is taken over 20,000 cycles after 3,000 cycles of warm-up. A read counts as held when one of its
       memory ARs leaves more than 16 cycles after its AR handshake and at most 8 cycles after the memory B of a
       write of its host that was in flight at that handshake. At a higher write load more reads are delayed for
       other reasons, and a retire close to their AR would count them too. A memory AR that leaves before the memory
       B of an earlier overlapping write of its host fails the test.
     - Share of reads held, the share held behind an overlapping write, and the memory W load reported, no target
   * - perf_small_reads
     - Back-to-back 32-byte reads (one host beat each) through window 0 with up to 80 queued per host, four AXI IDs
       in turn, RREADY always high and memory R latency fixed at 20 cycles, so that the 64 read slots do not set the
       rate. Host 0 alone, then all four hosts, then host 0 alone on one AXI ID, each over 20,000 cycles after 5,000
       cycles of warm-up. Every read must return the data the model predicts.
     - Host R beats per cycle of each host and memory R beats per cycle reported, no target

.. list-table:: Drain tests
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and pass condition
   * - drain_idle
     - START on an idle bridge: the whole sequence, its registers, the interrupt, the exact log, the snapshot and the
       release. Trigger to acknowledge and to done reported.
   * - drain_log_disabled
     - A drain with LOG_EN clear writes no burst and reaches DONE after the gather.
   * - drain_log_ids
     - Two drains into one log address with different DRAIN_LOG_ID values, the second by a power-fail warning. Each log
       carries its own ID, and RELEASE is refused while the warning is held.
   * - drain_glitch
     - Pulses up to one cycle shorter than DRAIN_FILTER are counted as glitches and start nothing, a pulse of exactly
       the filter length drains, and a filter of 0 acts as 1.
   * - drain_pf_disabled
     - A warning with PF_EN clear sets PF_IGNORED and starts nothing, START still drains with its own cause, a longer
       filter written under the warning keeps the filtered warning high, and setting PF_EN under the warning drains at
       once.
   * - drain_registers
     - Reset values, masks, read-only and write-only registers, refused strobes and addresses, and the configuration,
       START and RELEASE writes refused outside IDLE and DONE, including during a quiesce held by a held B.
   * - drain_trigger_collisions
     - A configuration write and a START in the cycle of a power-fail trigger, and warnings passing the filter in
       GATHER and in LOG.
   * - drain_load
     - Four hosts writing back-to-back 256-byte bursts, B after 300 to 800 ns, then a power-fail drain. Every write
       accepted before the drain point is in the snapshot. Trigger to acknowledge and to done reported.
   * - drain_flush_pending
     - Flushes waiting for B, a held FLUSH_SYNC and a record waiting for GRP_COALESCE at the trigger. The quiesce waits
       for the flushes and not for the record, which still goes out with the request high.
   * - drain_handshake_edge
     - AW and AR handshakes in the cycle the request rises, a two-segment write whose beats come after the drain
       point, and an AW presented a cycle later, held until the release.
   * - drain_timeout
     - A memory B held past DRAIN_LIMIT with a flush behind it: TIMEOUT, the trackers in the log, ``drain_ok`` low, and
       a late acknowledge that changes nothing. Then DRAIN_LIMIT 0, idle and with a write accepted in the request
       cycle, which the log still shows. Last, DRAIN_LIMIT 1 to 8 on the idle bridge, one of which runs out in the
       cycle the acknowledge rises and must time out.
   * - drain_rready_held
     - One host keeps RREADY low with its reads filling its read trackers and its writes behind them. The quiesce times
       out with that host's busy bit, and the other hosts' writes are in the snapshot.
   * - drain_error_after_clear
     - A failed write whose flush completes with error while its record waits for GRP_COALESCE, with a GRP_ERR clear
       before and after it. The log shows the error and ``drain_ok`` is low.
   * - drain_error_open_epoch
     - A write that fails after the last flush of its group. The log shows error pending and ``drain_ok`` is low, and
       the next flush reports the error.
   * - drain_release_race
     - The filtered warning rising at each cycle offset around an accepted or refused RELEASE. A drain always follows
       in the first IDLE cycle.
   * - drain_link_down
     - A link-down of one host in mid-burst during the quiesce, with another host's non-persistent writes in flight.
   * - drain_log_slverr
     - A log B with SLVERR sets LOG_ERR with ``drain_ok`` low, then a clean log.
   * - drain_log_timeout
     - A log B held past LOG_LIMIT and taken late, then a log AW held past LOG_LIMIT that a later drain waits for, past
       its own limit, and a drain after that offers its burst in the cycle after the AW is taken. Last, seven drains
       with the log B released around the end of LOG_LIMIT, one of which arrives in the cycle the limit runs out and
       must be dropped.
   * - drain_log_id_wrap
     - A log B held while sixteen drains pass, so that the AWID wraps. The drain with the same AWID offers its burst
       only after that B (a counterexample of the quiesce model).
   * - drain_release_traffic
     - Random host traffic and flushes around a drain, then service resumes with every bridge check on, and a last
       drain logs every GRP_SEQ as the hosts read it.
   * - drain_reset
     - Global reset in QUIESCE, accesses on every port in the first cycle after it, and the drain count restarting.
   * - drain_random
     - Random traffic, errors and warning pulses at random cycles on three seeds, each drain checked as it ends.

The reference model checks every drain from the ports: the trigger and its causes, the drain point, no host AW or AR
handshake from the drain point until the cycle after the request falls, no acknowledge before every write accepted
before the drain point has its B or was dropped and every flush has completed, the clean or timeout outcome, the
exact log and its AW, the log B outcome, ``drain_done``, ``drain_ok``, the sequencer's registers and
``drain_irq``. At the snapshot the scoreboard checks that a clean drain holds every persistent write accepted before
the drain point with an OKAY B, and that every flush the log shows completed with success has its group's earlier
persistent writes in the snapshot.

.. list-table:: Mirroring system tests
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Stimulus
     - Pass condition
   * - mirror_smoke
     - MIRROR_BASE 0x5A3 and EN in OFF, then every host writes 256-byte and 40-byte bursts to its four persistent
       windows, a plain write and a flush.
     - SYNC read back. Every write OKAY and its bytes in both images, the plain one only in the local image, one
       link burst per persistent memory burst at the partner address, the images equal, and MIRROR_MISSED,
       MIRROR_HELD and MIRROR_STATUS zero.
   * - perf_mirror_throughput
     - Mirroring on, all hosts write back-to-back 256-byte bursts to random blocks of their own window, fabric and
       partner B after 300 to 800 ns, measured over 200,000 cycles after 5,000 cycles of warm-up.
     - Memory W utilization of at least 92%, MIRROR_HELD zero. Link W utilization and MIRROR_HELD reported.
   * - perf_mirror_isolation
     - As perf_mirror_throughput with MIRROR_TIMEOUT 0x40000, two runs with the same seed. In the second, the link
       holds every B of ID 0 for 26,653 cycles (50 us), and the write bytes of hosts 1 to 3 are compared over that
       window.
     - Each other host loses at most 5%
   * - drain_mirror_load
     - Four hosts write back-to-back 256-byte bursts to fresh blocks with mirroring on, B after 300 to 800 ns, then
       a power-fail drain and the release.
     - Clean log with no error, ``drain_ok`` high, every write accepted before the drain point in both snapshots, and
       the images equal at the end.
   * - drain_mirror_hang
     - Every link B held, MIRROR_TIMEOUT 6,000 and DRAIN_LIMIT 40,000, hosts 0 and 2 write groups 1 and 3, then
       START. Afterwards the link is released and RESUME written.
     - The quiesce is acknowledged, the writes get SLVERR, the log shows error pending for exactly those groups,
       ``drain_ok`` is low, the engine is BROKEN with TIMEOUT and MISSED set, MIRROR_MISSED counts every failed burst
       and ``mirror_irq`` is high. RESUME is taken once the owed B have returned.
   * - mirror_host_link_down
     - A host link drops for 50 cycles in mid-burst while that host and the others write with mirroring on.
     - The cut write gets SLVERR, every burst that reached the engine is mirrored and answered, and the images equal.
   * - mirror_reset_midtraffic
     - Global reset with mirrored traffic and link bursts in flight, and accesses on the bridge and the engine's APB
       in the first cycle after it. Then mirroring again with random traffic.
     - The engine's reset values, OFF, and with mirroring back on every burst mirrored and the images equal.
   * - mirror_random
     - Four hosts run random traffic on four persistent windows and a plain one, and write their own 64-byte lane of
       16 blocks of a shared persistent window, so that writes of different IDs meet on blocks and never on bytes.
       Fabric and link B fail at 0.2%, MIRROR_TIMEOUT is 3,000, and one disturbance at a time comes at random: a
       hang of one ID or of all, shorter or longer than the timeout, a link drop of 2 to 600 cycles, or EN cleared for
       up to 3,000 cycles. Firmware polls MIRROR_STATE and writes RESUME or EN once nothing is outstanding, and now
       and then too early or writes MIRROR_TIMEOUT in SYNC. Three seeds.
     - The engine's model agrees with every port event and register read, and the counts of each disturbance are
       reported.

The engine's reference model watches every mirroring test except the two performance tests, and its scoreboard every
one but mirror_random. In the tests other than mirror_random, every persistent burst on the bridge memory port while
the engine is in SYNC is also paired with the next link burst, which must carry its ID, length, bytes and the partner
address. Its B to the bridge must come after the fabric B and the link B, and be the fabric's error if there is one,
otherwise SLVERR if the link B was not OKAY, otherwise OKAY.

Mirroring engine
~~~~~~~~~~~~~~~~

The engine has a transaction-level model of its own, written from the mirroring engine specification, and a
scoreboard. Both watch every port of the engine: the bridge memory port, the fabric side, the link, ``mirror_link_up``,
the engine's APB and ``mirror_irq``. The directed tests below attach both to the harness, beside the bridge's model.
``make model-test`` also runs the model alone against hand-worked cases: the treatment of a write that leaves the
overlap check in the cycle of an EN write, each row of the B table, a break with a link B matched in the break cycle
(timeout and link-down), a B that a faulty engine would take as a match instead of dropping it as owed, a timeout in
SYNC and in OFF, every refusal rule of EN, RESUME and the configuration, overlap holds and their release cycle, and
the interrupt. Each case is given once as the engine must behave and once with one fault, which the model must report.

The model steps the engine cycle by cycle. A write leaves the overlap check in the cycle before its AW is first
offered on the fabric side, and the model takes that to be the cycle before the fabric AW handshake, which holds
while the fabric keeps AWREADY high. In that cycle it fixes the write's treatment from the state after any break of
the cycle. It pairs every fabric AW, link AW and W beat with the bridge's write and compares address, ID, length and
data, with MIRROR_BASE in bits 63:52 of the link address. A link B handshaken in cycle t is matched in t+1, dropped if
its ID owes one, and the break, its causes, the failed writes and the owed counts follow the specification's rules. A
timeout expires in cycle e + MIRROR_TIMEOUT + 1 for the oldest waiting write of its ID, which left the check in e. The
model predicts the response and the MIRROR_MISSED count of every B to the bridge, and per ID the order of those B. It
predicts the PSLVERR of every APB write and the value of every read, the interrupt level of every cycle, and at each
snapshot and at the end the partner image from the link bursts and their B.

With AWREADY held high on the fabric and the link, as in the directed tests, the model also checks timing. A write
must leave the check in the first cycle of stage 2 that has no overlap with an outstanding persistent write of
another ID, no full table and no full ring, and MIRROR_HELD must count exactly the cycles held on an overlap. The B
of a write must be given to the bridge within two cycles of the cycle in which it became complete, unless the
bridge's B channel carries another B in that cycle.

.. list-table:: Mirroring engine scoreboard checks
   :header-rows: 1
   :widths: 30 70

   * - Invariant
     - Check
   * - Each side gets each ID's writes in acceptance order, none lost or duplicated
     - Every fabric AW must be the next bridge write of its ID, with its address, length and AWUSER. Every link AW
       must be a later persistent write of its ID than the last one copied, with the same address bits 51:0 and
       length. W beats on each side must equal the bridge's beats in AW order. At the end every write has its fabric
       AW, beats and B, every copy its link beats and B, and every write its B to the bridge.
   * - No OKAY before both copies
     - An OKAY B to the bridge needs an earlier OKAY fabric B and, for a copied write, an earlier OKAY link B. A copy
       sent after an OKAY to the bridge fails the test.
   * - Success means protected in both appliances
     - At every power-fail snapshot, each byte whose last link copy was answered OKAY to the bridge must hold that
       copy in the partner snapshot. A success record implies OKAY B for the group's writes, so this extends the
       bridge's snapshot check to the partner. mirror_flush_record checks both images at the record itself.
   * - Copies equal
     - At the end, every byte whose last persistent write was copied with an OKAY fabric B and an OKAY link B holds
       that write's value in the local and in the partner image.
   * - Nothing left outstanding
     - The model's rings, table and owed counts are empty at the end, and each test reads MIRROR_STATE with no link
       burst outstanding or owed.

.. list-table:: Mirroring engine tests
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Stimulus
     - Pass condition
   * - mirror_plain_and_mirrored
     - A persistent write in OFF, then MIRROR_BASE 0x3A5 and EN, and every host writing its four persistent windows
       and its non-persistent window. Then one write whose fabric B and link B are held and let go in one cycle, and
       two writes of IDs 0 and 1 whose heads complete in one cycle.
     - Every write OKAY, the persistent ones at their partner address and in both images, the others and the write
       of OFF only local. MIRROR_MISSED, MIRROR_HELD and MIRROR_STATUS zero. Both same-cycle cases seen at the ports.
   * - mirror_flush_record
     - A 4 KiB record as sixteen 256-byte writes to group 1 of host 0 in SYNC, then FLUSH_REQ with tag 0x2A.
     - Success record, and both images taken in the record's cycle hold every byte, each link B before the record.
   * - mirror_overlap_hold
     - Host 0 writes a block of the shared window with its link B hung, host 1 writes the same block and host 2
       another one behind it. After 1,500 cycles the link B is let go. Then the same overlap again, ended by EN 0.
     - Host 1's write does not leave the check until the cycle after host 0's B, host 2's waits behind it, and
       MIRROR_HELD counts the held cycles. With EN 0, the held write leaves as plain in the next cycle.
   * - mirror_overlap_back_to_back
     - Hosts 0 and 1 write one block, submitted until their AWs reach the engine in consecutive cycles. Then host 0's
       link B is released so that its B to the bridge lands in the stage 1 cycle, and then in the first stage 2
       cycle, of host 2's write to the block.
     - The second AW waits for the first one's B. The write whose entry was freed in its stage 1 cycle is not held,
       the one freed in stage 2 is held one cycle. Each coincidence is confirmed from the port events.
   * - mirror_link_slverr
     - The link answers one of four writes of group 1 with SLVERR, then a flush, the link healed, GRP_ERR and
       MIRROR_STATUS cleared and RESUME.
     - That write SLVERR, a break on LINK_ERR alone, error record and GRP_ERR set, then a mirrored OKAY write.
   * - mirror_link_down_midburst
     - Twelve 256-byte writes with link WREADY at 25%, and the link dropped for 200 cycles while a link burst is half
       sent.
     - A break on LINK_DOWN in the cycle after the fall, the copies already queued still sent and their SLVERR B
       dropped as owed, MIRROR_STATUS without LINK_ERR, and mirroring back after RESUME.
   * - mirror_hang_timeout
     - MIRROR_TIMEOUT 2,000, every link B hung, six writes of hosts 0 and 1, then the link released and RESUME.
     - A TIMEOUT break in the cycle the model gives, every write SLVERR, MIRROR_MISSED 6, owed B dropped and mirroring
       back after RESUME.
   * - mirror_hang_en_cleared
     - MIRROR_TIMEOUT 3,000, every link B hung, sixteen writes of group 1, then EN 0 before the timeout.
     - Every write SLVERR at most MIRROR_TIMEOUT plus 4 cycles after it left the check, or 3 after its fabric B,
       STALE_TIMEOUT without a break, EN refused while B are owed, error record, and EN taken once they return.
   * - mirror_break_cycle_b
     - The oldest write's link B handshaken in the cycle before a timeout expiry, then an OKAY link B in the cycle the
       link falls, each followed by RESUME and writes of every host. Last, link drops placed so that an AW leaves the
       check in the break cycle.
     - In both breaks the B is matched in the break cycle, its write is OKAY, the younger write is SLVERR, the owed
       count returns to zero and RESUME is taken. The AW leaving in the break cycle is broken and SLVERR.
   * - mirror_resume_refused
     - MIRROR_TIMEOUT 1,500 and host 1's link B hung on a shared block, then RESUME, the hang released, RESUME
       again and host 2's write to the block.
     - The first RESUME refused with one owed B, the owed copy landing OKAY, the second RESUME taken, and both images
       holding host 2's data.
   * - mirror_broken_then_resume
     - A link-down break, then a write in BROKEN whose fabric B is held until after RESUME.
     - The write is broken and answered SLVERR in SYNC, GRP_ERR set, the flush reports error, MIRROR_MISSED 1.
   * - mirror_en_unmirrored_outstanding
     - A persistent write of host 0 in OFF with its fabric B held, then EN and host 1's write to the same block.
     - Host 1's write waits until host 0's B and is mirrored, and both images hold its data.
   * - mirror_fabric_error
     - A fabric SLVERR on one mirrored write.
     - The fabric's SLVERR to the bridge, no break, MIRROR_MISSED 1 and MISSED, the data only in the partner image.
   * - mirror_registers
     - Every register after reset, writes of all ones, unaligned and unused addresses, partial strobes, writes to
       read-only registers, every refusal rule in OFF, SYNC and BROKEN, a W1C landing in the break cycle, and
       RESUME, EN 1 and EN 0 each landing in a break cycle.
     - Reset values and field widths, PSLVERR exactly where the specification gives it, LINK_DOWN kept over the W1C,
       ``mirror_irq`` following status and enable, RESUME refused in the break cycle, EN 1 without effect, EN 0
       entering OFF while the break fails the waiting write.
   * - mirror_link_stalls
     - Link WREADY held low while eight 256-byte mirrored writes arrive, then link AWREADY held low while twelve
       128-byte writes arrive, each stall let go after 600 cycles.
     - The bridge's W stops after the 16 beats of the link buffer and no link beat is taken, then writes stop
       leaving the check and no link AW is taken. Every write OKAY and in both images.
   * - mirror_break_causes
     - MIRROR_TIMEOUT 800 and host 0's link B hung, the link dropped so that it is seen down in the expiry cycle the
       model gives, RESUME with the link down, then the link back, RESUME, and EN 0 twice.
     - One break on TIMEOUT and LINK_DOWN in the expiry cycle, the write SLVERR, RESUME refused and then taken, the
       next write mirrored OKAY, and EN 0 in OFF taken with the state left OFF.

Cover points of the mirroring engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Cover point
     - Reached by
   * - State OFF to SYNC by EN (``enable_to_sync``)
     - mirror_plain_and_mirrored, mirror_registers
   * - State SYNC to BROKEN by a break (``sync_to_broken``)
     - mirror_link_slverr, mirror_hang_timeout
   * - State BROKEN to SYNC by RESUME (``resume_to_sync``)
     - mirror_link_slverr, mirror_hang_timeout, mirror_break_cycle_b
   * - State SYNC to OFF with link bursts outstanding (``sync_to_off_outstanding``)
     - mirror_hang_en_cleared, mirror_overlap_hold, mirror_registers
   * - State BROKEN to OFF by EN 0 (``disable_in_broken``)
     - mirror_registers
   * - Break cause LINK_ERR (``break_link_err``)
     - mirror_link_slverr
   * - Break cause TIMEOUT (``break_timeout``)
     - mirror_hang_timeout, mirror_break_cycle_b, mirror_resume_refused
   * - Break cause LINK_DOWN (``break_link_down``)
     - mirror_link_down_midburst, mirror_break_cycle_b, mirror_broken_then_resume
   * - Timeout outside SYNC, STALE_TIMEOUT (``stale_timeout``)
     - mirror_hang_en_cleared
   * - Response plain with the fabric's OKAY (``okay_plain``)
     - mirror_plain_and_mirrored
   * - Response plain with a fabric error (``plain_fabric_error``)
     - random_errors
   * - Response mirrored, both OKAY (``okay_mirrored``)
     - mirror_plain_and_mirrored
   * - Response mirrored, fabric error and OKAY link copy (``fabric_error_mirrored``)
     - mirror_fabric_error
   * - Response mirrored, link B not OKAY (``slverr_link_error``)
     - mirror_link_slverr
   * - Response mirrored, link copy failed by a break (``slverr_link_failed``)
     - mirror_hang_timeout, mirror_link_down_midburst
   * - Response broken (``slverr_broken``)
     - mirror_broken_then_resume, mirror_break_cycle_b
   * - Overlap held and released at the other ID's B (``hold_released_by_free``)
     - mirror_overlap_hold
   * - Overlap with an unmirrored write of OFF (``hold_on_unmirrored_only``)
     - mirror_en_unmirrored_outstanding
   * - Owed B dropped with SLVERR (``owed_b_dropped_slverr``)
     - mirror_link_down_midburst
   * - Owed B dropped with OKAY (``owed_b_dropped_okay``)
     - mirror_resume_refused, mirror_hang_timeout
   * - RESUME refused while a B is owed (``resume_refused_owed``)
     - mirror_resume_refused
   * - EN refused while a B is owed (``enable_refused_owed``)
     - mirror_hang_en_cleared
   * - Link B of the oldest waiting write matched in a break cycle
       (``link_b_in_timeout_break``, ``link_b_in_link_down_break``)
     - mirror_break_cycle_b
   * - Link B matched in the expiry cycle of its own write's timeout (``link_b_in_own_expiry``)
     - mirror_break_cycle_b
   * - AW leaving the check in a break cycle (``issue_in_break``)
     - mirror_break_cycle_b
   * - EN 0 written in a break cycle (``enter_off_in_break``)
     - mirror_registers
   * - RESUME or EN 1 written in a break cycle (``refused_resume_in_break_cycle``, ``enable_in_break_cycle``)
     - mirror_registers
   * - Table entry freed in the stage 1 compare cycle (``free_in_compare``)
     - mirror_overlap_back_to_back
   * - AWs of two IDs to one block in consecutive cycles (``forward_hold``)
     - mirror_overlap_back_to_back
   * - AW held while the state leaves SYNC (``hold_ends_out_of_sync``)
     - mirror_overlap_hold
   * - Persistent write outstanding unmirrored when SYNC is entered (``sync_entered_unmirrored_outstanding``)
     - mirror_en_unmirrored_outstanding
   * - Fabric B and link B of one write in the same cycle (``fabric_and_link_b_of_one_write``)
     - mirror_plain_and_mirrored
   * - Link B of an ID that owes B (``link_b_dropped_as_owed``)
     - mirror_link_down_midburst, mirror_resume_refused
   * - Event and W1C of the same MIRROR_STATUS bit in one cycle (``event_beats_clear``)
     - mirror_registers
   * - Two IDs' ring heads complete in one cycle (``two_heads_complete``)
     - mirror_plain_and_mirrored
   * - Link W buffer full with the bridge's W held (``link_buffer_full``, ``bridge_held_by_link``)
     - mirror_link_stalls
   * - Link AW queue full with a write held in the check (``issue_held_by_link_aw``)
     - mirror_link_stalls
   * - Break on two causes in one cycle (``break_two_causes``)
     - mirror_break_causes
   * - RESUME refused with the link down (``refused_resume_link_down``)
     - mirror_break_causes

The cover properties of these points are in the engine's bound checkers, and those that no unit checker holds
are in ``dv/checkers/gdv_mirror_cover.sv``, bound to gdv_mirror. Two properties of the engine's top-level checker
cannot be reached in the system, because the bridge holds its B ready high and leaves reset with the engine. The
engine's own testbench (``dv/unit/mirror``) reaches them. It drives the bridge side with random B ready and presents
a write and a read in the first cycle after each reset, with a fabric and a link that answer after random delays
and backpressure, and checks every B response, the data and order on both sides, the link address and the read
data against the specification. It runs in ``make test`` and ``make coverage`` like the other unit testbenches.

A timeout cannot expire in BROKEN, because the break that entered BROKEN failed every waiting write and a write that
leaves the check in BROKEN is never mirrored. The model selftest has a case that checks this.

Cover points
------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Reached by
   * - Back-to-back requests of one host on the same line or group
     - hazard
   * - Write split into two segments at a 256-byte boundary
     - random_mixed, random_errors
   * - Read held behind an earlier write of the same host to the same line
     - random_mixed
   * - Empty flush behind an unfinished one
     - hazard, group_error
   * - Fifth flush of a group while four are pending (``fifth_flush_waits``)
     - fifth_flush, hazard, link_stale_ops
   * - Error in epoch n after epoch n+1 has drained
     - group_error
   * - Flush error after a failed persistent write
     - group_error, random_errors
   * - Error in an epoch after a GRP_ERR clear was recorded
     - group_error
   * - Error after the W beat of a GRP_ERR clear that waits in the stream
     - clear_behind_reg_queue, clear_behind_fifth_flush, clear_behind_held_reads, clear_error_before_w
   * - Firmware access queued or in the lookup at a link fall
     - fw_link_queued, fw_link_lookup
   * - Message of a masked vector left pending, sent at unmask (``pending_sent_on_unmask``)
     - msix_pending, msix_mask_late
   * - Coalesced batch, a flush joining an open batch of the same status (``batch_of_two``)
     - random_mixed, random_errors (GRP_COALESCE up to 63 cycles)
   * - Refused access of each cause
     - faults, random_mixed (misses)
   * - Reset with requests in flight, access in the first cycle after it
     - reset_midtraffic
   * - Link-down in the middle of a burst, with writes and reads in flight
     - link_down
   * - Outbound miss and host error on an outbound write
     - outbound
   * - Host at its write tracker cap of 128 with B held (``write_cap``)
     - trackers_at_limits, perf_isolation
   * - Peer-visible register write waiting for its barrier behind earlier memory writes (``barrier_wait``)
     - doorbell, barrier_hold
   * - Window disabled with requests in flight, WIN_BUSY drain
     - window_reprogram
   * - Request still in the lookup at WIN_CLR_EN, refused as a miss
     - window_reprogram
   * - Non-persistent write in a group, with its B held across a flush
     - nonpersistent_flush
   * - Vector masked between batch close and message grant
     - msix_mask_late
   * - Link-down after beat 4 of a split write
     - link_cut_split
   * - Dropped writes waiting to retire behind an older write, new write after the rise
     - link_short_drop
   * - Fifth flush and register writes held across a link-down
     - link_stale_ops
   * - Record address changed behind a waiting DB_SET
     - record_move
   * - Read held while later reads with its ID fill the read slots
     - held_read_trackers
   * - Write trackers used up, with a host held at its reserve of 16 (``write_reserve_no_spare``)
     - trackers_at_limits
   * - Every read tracker taken (``read_pool_empty``)
     - trackers_at_limits, held_reads_full
   * - Held-read queue of a host full (``held_reads_full``)
     - held_reads_full
   * - Register queue of a host full (``reg_queue_full``)
     - reg_queue_full
   * - Epoch write count at 128, the tracker cap of a host (``epoch_count_max``)
     - counters_max, trackers_at_limits
   * - Line table counter at 128, the tracker cap of a host (``line_count_max``)
     - counters_max
   * - Flush sequence wrapping from 0xFFFF to 0, with sequence 0 completing (``flush_seq_wrap``)
     - sequence_wrap
   * - Fault queue full and a further fault dropped (``fault_queue_overflow``)
     - random_mixed, random_errors
   * - Write buffer ring of a host full (``wbuf_ring_full``)
     - perf_isolation, perf_unaligned, random_mixed
   * - Link of each host falling with writes in flight (unnamed, one property per host)
     - link_down_each
   * - One scratchpad written by four hosts and APB in one cycle (``spad_five_sources``)
     - spad_same_cycle
   * - DB_SET and DB_CLR of one bit in one cycle (``db_set_clear_same_bit``)
     - doorbell_set_clear
   * - Drain sequencer in IDLE (``drain_idle``)
     - drain_idle
   * - QUIESCE entered (``drain_quiesce``)
     - drain_idle
   * - GATHER entered (``drain_gather``)
     - drain_idle
   * - LOG entered (``drain_log``)
     - drain_idle
   * - DONE entered (``drain_done_state``)
     - drain_idle
   * - RELEASE entered (``drain_release``)
     - drain_idle
   * - Drain triggered by the power-fail warning alone (``cause_power_fail``)
     - drain_log_ids, drain_load
   * - Drain triggered by START alone (``cause_start``)
     - drain_idle
   * - Warning and START in one trigger cycle (``cause_both``)
     - drain_trigger_collisions
   * - Power-fail cause added after the trigger (``cause_power_fail_added``)
     - drain_trigger_collisions
   * - DRAIN_STATUS.DONE set (``status_done``)
     - drain_idle
   * - DRAIN_STATUS.TIMEOUT set (``quiesce_timeout``)
     - drain_timeout, drain_rready_held
   * - DRAIN_STATUS.LOG_ERR set (``log_error``)
     - drain_log_slverr
   * - DRAIN_STATUS.LOG_TIMEOUT set (``log_timeout``)
     - drain_log_timeout
   * - DRAIN_STATUS.PF_IGNORED set (``warning_ignored``)
     - drain_pf_disabled
   * - DRAIN_STATUS.GLITCH set (``warning_glitch``)
     - drain_glitch
   * - Clean drain reaching DONE (``drain_clean``)
     - drain_idle, drain_load
   * - Timed-out drain reaching DONE (``drain_timed_out``)
     - drain_timeout, drain_rready_held
   * - Logging disabled, DONE after GATHER (``log_disabled``)
     - drain_log_disabled
   * - RELEASE refused while the filtered warning is high (``release_refused_under_warning``)
     - drain_log_ids, drain_release_race
   * - Warning passing the filter between RELEASE and IDLE (``warning_in_release``)
     - drain_release_race
   * - Configuration write refused in a trigger cycle (``config_refused_at_trigger``)
     - drain_trigger_collisions
   * - Host AW or AR handshake in the cycle the request rises (``host_handshake_at_request``)
     - drain_handshake_edge
   * - Acknowledge in the cycle DRAIN_LIMIT runs out (``ack_at_drain_limit``)
     - drain_timeout
   * - Log B in the cycle LOG_LIMIT runs out (``log_b_at_log_limit``)
     - drain_log_timeout
   * - Log burst waiting for an owed B of its AWID (``log_behind_owed_b``)
     - drain_log_id_wrap
   * - Late or unmatched log B dropped (``log_b_dropped``)
     - drain_log_timeout
   * - Reset during a drain (``reset_in_drain``)
     - drain_reset

Coverage
--------

Line and branch coverage is measured with Verilator, as the simulator counts neither. ``make coverage`` builds
the top-level harness and the unit testbenches again with ``--coverage-line --coverage-user``, runs
``dv/tests/cases/regression.list`` and every unit testbench with the seeds of ``make test``, and merges the
points with ``verilator_coverage``. Only files under ``rtl/`` are counted for lines and branches. Testbench,
checker and macro model files are left out, except that the cover properties of ``dv/checkers/`` are counted.

The top-level harness is compiled with ``TOP_JOBS`` jobs, and ``TOP_JOBS`` top-level tests then run at once, one
process each, with the performance tests, sequence_wrap and the random tests started first because they run
longest. The unit testbenches are built and run beside them at a lower priority, under a limit of ``JOBS``
compile jobs, and the seeds of a unit run at the same time. Both counts default to the number of cores.

A point is counted once per source location, and it is hit when any instance of its module hits it, so the
four host instances of a unit share their points. A line is every source line of a statement block, and a
branch is every arm of an ``if``, ``else`` or ``case`` that Verilator instruments.

.. list-table:: Coverage goals
   :header-rows: 1
   :widths: 40 60

   * - Measure
     - Goal
   * - Lines of ``rtl/``, after waivers
     - At least 90%
   * - Branches of ``rtl/``, after waivers
     - At least 90%
   * - Cover points of this plan
     - Each one reached by a test that passes in the same run
   * - Cover properties in the checkers
     - Each one hit at least once

The run fails if a build, a unit seed or a top-level test fails (tests listed as known issues excepted), if
either figure is under its goal, if a waiver lacks a line range or a reason or matches no point, if a cover
point is not reached, if a cover property is never hit or none is found, or if a passing run left no coverage
data. Its verdict is one line in ``build/results/coverage.txt``, ``PASS coverage: lines L%, branches B%`` or
``FAIL coverage:`` followed by the figures and the reasons, and the run prints its wall time before it.

.. list-table:: Coverage outputs in ``build/coverage``
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``summary.txt``
     - Lines and branches per file and per unit, the total, waived points, unused waivers, cover points and
       cover properties never hit
   * - ``uncovered.txt``
     - Every branch that was never taken and, per file, the lines never run
   * - ``annotated/``
     - Each source file with the hit count of every point
   * - ``merged.dat``
     - Merged points of every run, for ``verilator_coverage`` queries

Waivers
~~~~~~~

``dv/coverage_waivers.txt`` holds one waiver a line: the file, a line or range of lines, and the reason. A
waiver removes the lines and the branches that start on them from both counts. Waivers are kept for code that
no legal stimulus reaches, such as the default arm of a case that decodes every value, or code that only runs
while reset is asserted. A waiver whose lines are hit is still reported, so that a waiver never hides code that
tests can reach. A waiver that matches no point fails the run, because its lines have moved since it was
written and must be checked against the file again.

Cover points
~~~~~~~~~~~~

The cover points of this plan are checked by name. A cover point counts as reached when at least one test that
the table names passes in the coverage run. A test that is listed as a known issue does not reach its cover
points until it passes. Cover properties written in the bound checkers are counted by the same build and must
each be hit. A named cover property counts once, whatever the number of instances of its checker. An unnamed
one inside a loop over hosts counts once per host, so that every host must hit it. The cover points table
gives the name of the property that watches each point.
