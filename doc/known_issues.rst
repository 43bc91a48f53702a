Known issues
============

Every failing test, missed target, feature not yet built, check not run in CI and weakness found in the design is
listed here with its reason. A test listed in ``dv/tests/known_issues.txt`` still runs in ``make test`` and is reported as ``XFAIL``
without failing the run. No test is listed there in this revision.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Target
     - Best figure and reason
   * - Setup margin after synthesis
     - Every path should meet 1,876 ps with no negative slack, and with 190 ps (10% of the period) to spare as the
       aim, because slack moves by 100 ps and more between synthesis runs of nearly the same RTL. ``make synth``
       gives gdv_top +15.7 ps worst setup slack, so the clock is met, but 557 endpoints lie under 190 ps. Most of
       them are in the response router (293, worst +15.7 ps in the read order pick), whose RTL has not changed since
       release 1.0, and 124 run from the ``host_link_up`` input into the outbound port's job queue (+164 ps). On the
       RTL before, gdv_top missed the clock by 16.7 ps on 16 endpoints of the flush unit's record register, reached
       from ``host_link_up``. Three changes to that path were tried then and taken back (a window busy count that
       adds its increment a cycle late was kept), and the synthesis tool's higher effort gave -45.7 ps. That path now
       has no endpoint under 190 ps. Every unit meets timing at both corners after layout (``make pnr``), and the
       drain sequencer and the mirroring engine meet the clock after synthesis with 143 ps and 70 ps to spare.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Feature
     - Reason
   * - Media scrub-and-repair engine
     - The requirements ask for it as the third companion block of the bridge, beside the drain sequencer and the
       mirroring engine. Its RTL, specification and tests are not yet written.

Checks outside CI
-----------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Check
     - Reason
   * - ``make synth``
     - Synthesis of the bridge, the drain sequencer and the mirroring engine at full size takes about three minutes
       on three threads and 2 GB. It is run by hand before a release.
   * - ``make pnr``
     - Layout of the seven units, the drain sequencer and the engine's four units, each with its own synthesis, then
       the equivalence check and the gate-level tests, takes about 40 minutes on eight cores and needs about 25 GB of disk. It is run by
       hand before a release, for the units whose RTL changed (``PNR_UNITS``).
   * - ``make model``
     - The protocol models run outside CI by design. The flush model with two clears takes about eight minutes and
       is run by hand after a change to the clear rules.
   * - ``make mutant-equiv``
     - The equivalence proofs of mutant rows 02, 30, 45 and 51 take a few minutes each. They are run when the lines of
       those rows or the files that the proofs read change.
   * - Quiesce model with two log IDs
     - The quiesce model run by ``make model`` keeps one log AWID. The run with two AWIDs, which lets bursts of
       different drains pass each other, takes about ten minutes and is run by hand after a change to the log rules.
   * - Overlap model with five AWs
     - The mirroring overlap model run by ``make model`` sends four AWs a run. The run with five takes about five
       minutes on three threads and is run by hand after a change to the overlap pipeline.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Description
   * - Small reads on one ID
     - A read slot that waits behind an older slot of the same AXI ID is picked three cycles after that slot's pick
       at the earliest. One host issuing 32-byte reads back to back on one ID gets 0.333 R beats per cycle
       (``perf_small_reads``), against 1.000 on four IDs. By the same bound, 64-byte reads on one ID return at most
       two beats in three cycles, and reads of 96 bytes or more are not slowed. These two figures were not measured.
   * - Bounded proof
     - The proof of the flush records is bounded at depth 8 (``flush_records``). Its properties compare 16-bit
       sequence numbers over half their range, and FLUSH_SYNC and stale flushes can keep completing while a record
       waits for the outbound port, so after 32,768 such completions a property no longer holds in a reachable
       state and cannot be made inductive. Depth 10 ran past eight minutes.
   * - Scoreboard sequence wrap
     - A record whose sequence number matches two completed flushes of its group a full wrap apart (65,536
       completed flushes with no record between them) is refused by the scoreboard and fails the test, because the
       ports cannot tell the two apart. No test does this.
   * - Coverage before reset
     - The harness runs a few clock edges with random register values before it asserts reset, so a line or branch
       can be counted as covered from that random state alone. The MSI-X field decode was one such case, and its
       default arm has been removed.
   * - Reads holding a drain
     - A host's requests are performed in stream order, so a read that waits for a read tracker holds back that host's
       later writes, and a host that keeps RREADY low with its read trackers full holds them past any DRAIN_LIMIT.
       The quiesce then times out and the log shows the host's busy bit (``drain_rready_held``). A read accepted
       before a link-down keeps its tracker until its SLVERR beats are taken, so the same holds on a dead link whose
       controller keeps RREADY low. This is left as it is, because a PCIe requester must accept its own completions.
   * - Missing W beats holding a drain
     - A write whose W beats never come, a refused one or one accepted before a link-down included, holds the
       quiesce until DRAIN_LIMIT runs out. The log names the host by its busy bit.
   * - The log's own result
     - The log cannot carry the result of its own write, so a log that reads as protected can belong to a drain whose
       ``drain_ok`` was low because the log write itself failed or timed out.
   * - Quiesce proof environment
     - The bridge's quiesce proof (``top_quiesce``) takes the idle flags of the ordering point and the flush unit as
       proved by ``wr_tracker_idle`` and ``flush_idle``. Those proofs hold under the interface assumptions of the
       unit proofs, which no proof checks on the bridge. That the acknowledge stays high while the request does,
       and that the W buffer and the scheduler are empty at the acknowledge, are checked only by assertions in
       simulation.
   * - Acknowledge in the cycle the request falls
     - The drain proofs assume that the bridge's acknowledge does not fall in the cycle in which the request falls.
       This is checked only by an assertion in simulation. Without it ``drain_request`` still passes and
       ``drain_done`` took 249 s, too close to the proof time limit.
   * - Mutant rows 31 to 33
     - A draw with the recorded seed and commit now gives other lines, and the options of that draw were not
       recorded, so these three rows cannot be drawn again. They stay in the table with their verdicts.
   * - Engine proofs by unit
     - The overlap check and the completion unit are proved apart (``mirror_hazard_overlap``, ``mirror_join_order``,
       ``mirror_join_owed``, ``mirror_join_answer``), each assuming the other's side of their interface, and the
       register file's rules for entering SYNC and changing MIRROR_TIMEOUT are assumptions of the completion proofs.
       The fork and the engine as a whole are not proved. The completion proofs take MIRROR_TIMEOUT from 0 to 3.
   * - Answer bound
     - ``mirror_join_answer`` proves that a mirrored write is answered by the later of its fabric B and its timeout
       plus 10 cycles at the small size, only while the bridge holds ``bmem_bready`` high, as it does. The bound is
       not shown to be tight.
   * - Overlap holds every host
     - A mirrored AW held on a true overlap blocks every AW behind it, so hosts that write one block at the same time
       slow all hosts for a link round trip (``mirror_overlap_hold``). This is a limit of the engine.
   * - Link B of an idle ID
     - A link B of an ID with no outstanding link burst is dropped. It is a protocol error of the link controller,
       which the engine's checker reports, and the engine does not count it.
   * - Leave cycle in the engine's model
     - The reference model takes the cycle in which a write left the overlap check as the cycle before its fabric AW
       handshake, which is exact only while the fabric holds AWREADY high. The tests that check the treatment of a
       write in the exact cycle of a break or a state change therefore keep the fabric's AWREADY high, and the other
       tests check the treatment within the allowance of the model.
   * - Firmware bursts at a link fall in the model
     - The reference model sees handshakes, not VALID levels, so it cannot tell which firmware AW or AR was presented
       on a host's outbound master in the fall cycle. It accepts the first handshake on each channel after the fall
       as one presented by then. ``fw_link_queued`` and ``fw_link_lookup`` check the exact outcome of their cases
       themselves.
   * - A dropped write's GRP_ERR in the model
     - The reference model takes the cycle in which a write dropped at a link-down sets GRP_ERR as any cycle from the
       fall on, so it never requires GRP_ERR to read 1, or a later flush to report error, because of a drop. It
       checks the drop through the epoch's error bit of the first flush that covers it. ``link_lookup_write`` checks
       that GRP_ERR reads 1 after the rise. No test checks that a clear whose W handshake came before the fall keeps
       the drop.
   * - Flush latency after the fabric's B
     - The engine adds three cycles to the B, so a FLUSH_SYNC read returns 12 cycles after the fabric's B of the last
       covered write (``perf_flush_latency``), while the bridge's target of 12 cycles is met with 9 cycles from the B
       at its own memory port.
