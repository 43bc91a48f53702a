Design review
=============

The plan was reviewed before design work by working concrete cases through it: operations that meet on the same
state, full queues, errors and resets in mid-operation, and the bandwidth and latency budgets. A second review of the
plan added the cases marked R2. Each case that held is listed with the fix taken and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - One host alone holds the ordering point. W(X) is in stage 2 while R(X) reads the line counters in stage 1, sees
       zero and passes, so the read returns stale data. W(X) then W(X) loses an increment and the counter later
       wraps, so every read of that bucket waits for ever. A retire between a write's two stages is lost the same way.
     - high
     - Stage 2 updates every shared count by increment or decrement on the live value, stage 1 sees stage 2 by
       forwarding, and a retire in the same cycle merges with the increment.
     - ``same_line``, ``hazard``; unit testbench of the ordering point; ordering-point model
   * - 2
     - The same gap on the epoch pointer and the allocation sequence. FLUSH then W counts W into the closed epoch, so a
       later flush reports success with W in flight. W then DB_SET gives the doorbell a barrier that misses W.
     - high
     - As row 1.
     - ``flush_write_order``, ``doorbell``, ``hazard``; unit testbench of the ordering point
   * - 3
     - A GRP_ERR clear deferred to sequence 7 is applied just before flush 7 completes and erases a B error on a write
       of epoch 7 that arrived after the clear, so flush 7 reports success for lost data. A link-down drop followed by
       the new driver's clear does the same.
     - high
     - Every epoch keeps its own error bit. A flush reports error if its epoch bit or GRP_ERR is set, and the clear
       touches GRP_ERR only.
     - ``error_after_clear``, ``group_error``, ``link_down``, ``link_cut_split``; flush unit testbench; flush protocol model
   * - 4
     - WIN_BUSY is raised for reads but lowered only at write retire, so it never drains. A split write is counted
       once and retired twice, so the count wraps.
     - medium
     - Segments are counted, reads included. The window travels with write and read trackers, and the count drops at
       write retire, read tracker release and link-down drop.
     - ``window_reprogram``, ``link_cut_split``
   * - 5
     - A window without the persistent bit still has a group. Its writes drain the epoch as soon as they are accepted,
       and a success record goes out while a power-fail snapshot lacks the data.
     - medium
     - Only persistent writes count in an epoch. A B error on a non-persistent write sets the host's MEM_ERR instead.
     - ``nonpersistent_flush``
   * - 6
     - A 256-byte write at offset 0xC0 splits in two. The first segment is complete after one beat and issues. The link
       falls at beat 4 and the write is dropped, but 64 bytes of it are already in memory.
     - medium
     - A segment is eligible only once the last W beat of its whole burst has been accepted.
     - ``link_cut_split``, ``link_down``
   * - 7
     - The record and message wait behind a firmware burst. The host masks the vector meanwhile and the message is
       still sent.
     - low
     - Mask, address and data are read when the message is granted. A masked vector sets its PBA bit, and unmasking
       sends the pending message.
     - ``msix_mask_late``, ``msix_pending``
   * - 8
     - The W buffer write port takes one row a cycle, equal to the memory drain, so its round robin and not the memory
       arbiter sets the shares, and 4:2:1:1 comes out as 1:1:1:1.
     - high
     - The write port is arbitrated by the same weights as the memory scheduler, and host 0 must be able to write a
       beat every cycle.
     - ``perf_fairness_equal``, ``perf_fairness_weighted``, ``perf_throughput``; scheduler unit testbench
   * - 9
     - Read buffer banks chosen by tracker parity. A four-row burst holds one bank for four cycles while a row feeds a
       host for two, so two reading hosts reach only two thirds of the memory read rate.
     - medium
     - Banks are selected by row bit 0, so the rows of a burst alternate, and each host port reads two rows ahead.
       A one-beat burst of an odd tracker is placed in bank 1, because 32-byte reads all use row 0 and would
       otherwise meet their own returns in bank 0.
     - ``perf_reads``, ``perf_reads_two``, ``perf_small_reads``
   * - 10
     - The line table needs two updates per bank per cycle, which no macro offers, and a held read blocked its host's
       writes and flushes.
     - medium
     - The counters are flops, partitioned per host. A held read leaves the stream for a held-read queue and is
       released by the retire sequence.
     - ``perf_isolation``, ``random_mixed``, ``held_read_trackers``, ``held_reads_full``, ``perf_read_held``
   * - 11
     - A two-segment request needs two tracker-state writes, and the RAM has one write port.
     - low
     - A two-segment request takes two ordering-point cycles. Small mixed traffic is limited to half the combined rate.
     - ``perf_unaligned``
   * - R2-1
     - GRP_ERR is set and flush 5 is pending. The host clears GRP_ERR (recorded with sequence 6) and write X then fails
       in epoch 6. The old clear is applied just before flush 6 completes, so flush 7 finds GRP_ERR clear and a clean
       epoch and reports success although X was lost.
     - high
     - Errors whose memory B comes in the cycle of the clear's W handshake or later set an error-after-clear bit, and
       applying the clear loads GRP_ERR from that bit.
     - ``error_after_clear``, ``clear_behind_reg_queue``, ``clear_behind_fifth_flush``, ``clear_behind_held_reads``;
       flush unit testbench; flush protocol model
   * - R2-2
     - A read of line X is held behind its write. Later reads with the same ID take every read tracker the host may
       have and cannot return ahead of the held read, which needs a tracker when released, so the port hangs.
     - high
     - The read tracker is allocated at the ordering point, before the read can enter the held-read queue.
     - ``held_read_trackers``; unit testbench of the ordering point
   * - R2-3
     - After a short link-down, dropped trackers D1 to D3 wait behind write A for their retire. A new write E issues, and
       the B of E arrives while D1 is the oldest entry, so it retires the wrong tracker.
     - high
     - After a drop no AW of that host is issued until its dropped trackers have retired.
     - ``link_short_drop``; unit testbench of the ordering point
   * - R2-4
     - DB_SET waits in the register queue for earlier writes. A following GRP_RECORD write waits behind it, while the
       next FLUSH_REQ passes on the stream and writes its record to the old address.
     - high
     - Writes of the group registers travel with the flushes from the ordering point to the flush unit, not through
       the register queue.
     - ``record_move``
   * - R2-5
     - A fifth FLUSH_REQ and queued register writes accepted before a link-down reach the flush unit and the register
       file after the link is back up, and act on the new driver's state.
     - high
     - Every operation of the host held in the bridge is marked stale at the link fall. Stale flushes complete
       silently and stale register operations have no effect.
     - ``link_stale_ops``, ``link_down_each``

Drain sequencer
---------------

The plan of the power-loss drain sequencer, with the bridge's quiesce and status ports, was reviewed the same way
from the requirements, the bridge specification and that plan. Each case is fixed in the drain sequencer
specification and the bridge specification as they now stand.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - A persistent write gets SLVERR, the host clears GRP_ERR, and a later flush completes with error while its
       record waits for the coalescing timer. The drain is acknowledged and the log shows the flush completed with
       GRP_ERR clear and ok high, so the lost write reads as durable. An error on a write after the last flush sits
       only in the open epoch's error bit and is never logged.
     - high
     - The status port and the log carry, per group, the status of the last completed flush and an error-pending bit
       (GRP_ERR or the error bit of any epoch that no completed flush covers, the open one included). ``drain_ok``
       needs no error pending.
     - ``drain_error_after_clear``, ``drain_error_open_epoch``
   * - D2
     - A host keeps RREADY low. Its read trackers stay in use, its next read waits at the ordering point, and its later
       posted writes wait behind it in its stream, so the quiesce times out and those writes are lost, while the log
       shows the host with no trackers in use.
     - medium
     - Left as it is, because a PCIe requester must accept its own completions and a dead link takes the link-down
       path. The status port and the log carry a busy bit per host, and the specification states the case.
     - ``drain_rready_held``
   * - D3
     - RELEASE is accepted while the warning is still inside the filter. The filter passes in the next cycle, before
       the sequencer is idle, and a trigger outside idle was to be ignored, so no drain ever starts and the hosts
       resume as power fails.
     - high
     - The trigger is the level of the filtered warning with PF_EN, sampled in IDLE, so a drain starts in the first
       IDLE cycle. START outside IDLE gets PSLVERR.
     - ``drain_release_race``, ``drain_trigger_collisions``; sequencer checker
   * - D4
     - One boot ends with a planned drain and a clean log. In the next the supply collapses into a reset and no log is
       written. In the one after, software reads the first boot's log, valid and with drain count 1 because the count
       restarts at reset, and reports the second boot's flushes as durable.
     - high
     - Firmware writes a new DRAIN_LOG_ID at every boot before it sets PF_EN, and the log carries it.
     - ``drain_log_ids``, ``drain_reset``
   * - D5
     - The clean-drain promise counted non-persistent writes and writes dropped at a link-down during the quiesce, and
       link-down let AW handshakes complete with SLVERR during the quiesce.
     - medium
     - The promise covers persistent writes with an OKAY memory B. A quiesce refuses AW and AR on every host whatever
       its link state, while beats and responses of earlier transfers go on.
     - ``drain_link_down``, ``drain_handshake_edge``, ``drain_load``; bridge checker
   * - D6
     - Found by the quiesce model after the review. A drain's log B is held by the fabric past LOG_LIMIT. Sixteen
       drains later the AWID, the low bits of the drain count, comes round again, and the late B ends that drain's
       LOG as if it were its own, so ``drain_ok`` or LOG_ERR describe another drain's log.
     - medium
     - The sequencer keeps one owed-B bit per AWID and offers a burst only when no earlier burst of its AWID owes a B.
     - ``drain_log_id_wrap``; quiesce model; sequencer checker

The plan of the synchronous mirroring engine was reviewed the same way from the requirements, the plans of the bridge
and the drain sequencer, and the engine's plan. Each case is fixed in the mirroring engine specification as it now
stands.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - The overlap check was a hashed counting table. With four hosts writing random blocks and about 20 mirrored
       writes outstanding per ID, an AW hits a nonzero counter of another ID about a fifth of the time, and each hit
       holds the whole AW channel for a link round trip, so memory W utilization falls to about 25%. With host 0's
       link B held 50 us, the other hosts soon hit its counters and stop for the whole 50 us.
     - high
     - The check is exact, a 256-entry table of the blocks and IDs of outstanding persistent writes. Only a true
       cross-ID overlap holds, a limit with its own test, and mirrored throughput and isolation are the engine's own
       targets.
     - ``perf_mirror_throughput``, ``perf_mirror_isolation``, ``mirror_overlap_hold``
   * - M2
     - Host 1's mirrored write to block X is failed by a break while its link copy is still queued in the link
       controller. Firmware resumes at once, host 2 writes X, and the link delivers host 2's copy before the owed one,
       so the partner keeps the old data while the local copy and host 2's flush say the new.
     - high
     - SYNC is entered only while the link is up and no link burst is outstanding, owed ones included, otherwise
       PSLVERR. MIRROR_STATE shows outstanding and owed bursts.
     - ``mirror_resume_refused``; completion model
   * - M3
     - A persistent write leaves the overlap check in BROKEN and goes to the fabric only. Firmware copies and resumes,
       then the write's fabric B returns OKAY in SYNC and the host's flush succeeds, although the write was neither
       mirrored nor covered by the copy.
     - high
     - A write's treatment is fixed when it leaves the check. A persistent write that leaves it in BROKEN is answered
       SLVERR whatever the state at completion, and counted in MIRROR_MISSED.
     - ``mirror_broken_then_resume``; completion model
   * - M4
     - The link hangs with 40 mirrored writes of one ID waiting and firmware clears EN. The timeout ran only in SYNC,
       so nothing fails those writes and the host's B, trackers, flushes and a later drain stall for good. An AW that
       leaves the check in a break cycle could also escape the break.
     - high
     - The timeout runs in every state while a mirrored write waits for its link B and fails that ID's waiting writes.
       It is a break only in SYNC. A break also fails the write that leaves the check in its cycle.
     - ``mirror_hang_en_cleared``, ``mirror_hang_timeout``, ``drain_mirror_hang``; completion model
   * - M5
     - A timeout or link-down break falls in the cycle in which the oldest waiting write's link B arrives. The write is
       counted as owed and its B is matched as well, so the owed count is one too high. After RESUME the next write's
       OKAY link B is dropped as owed, that write times out, and every later RESUME repeats this until reset.
     - high
     - A link B in the break cycle is matched first, and only writes still waiting after it are counted as owed. A
       checker asserts that the owed count never exceeds the ID's outstanding link bursts.
     - ``mirror_break_cycle_b``; completion model; engine checker
   * - M6
     - Found while fixing M2. Host 0's persistent write to block X is outstanding unmirrored in OFF when firmware sets
       EN, and host 1 then writes X mirrored. The fabric may apply the two in either order while the partner sees only
       host 1's, so the copies differ with both writes answered OKAY.
     - high
     - The table holds every outstanding persistent write in every state, mirrored or not, and a mirrored AW waits for
       any of another ID to its block.
     - ``mirror_en_unmirrored_outstanding``; overlap model
