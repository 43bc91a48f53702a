Known issues
============

Every failing test, missed target, check not run in CI and weakness found in the design is listed here with its
reason. A test listed in ``dv/tests/known_issues.txt`` still runs in ``make test`` and is reported as ``XFAIL``
without failing the run. No test is listed there in this revision.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Target
     - Best figure and reason
   * - Timing margin after synthesis
     - Every path should meet 1,876 ps with at least 190 ps (10% of the period) to spare, because slack moves by about
       100 ps between synthesis runs. ``make synth`` gives +36 ps worst setup slack with no failing endpoint, +4 ps
       by the layout estimate, and 321 endpoints under 190 ps. The worst 121 start at the ``host_link_up`` input with
       its full input budget and end in the outbound port's AW register and job queue. Every unit meets timing at
       both corners after layout. The groups are listed in the synthesis document.

Drain sequencer not yet closed
------------------------------

The drain sequencer and the bridge's quiesce and status ports are in this revision with their specification, their
protocol model, their bound checkers, their top-level tests and ten mutant rows in CI. The sequencer is not yet part
of a release, because these steps of its closure are not finished:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Step
     - State
   * - Proofs
     - The sequencer's done, request and trigger properties are proved (``make formal``), with DRAIN_FILTER,
       DRAIN_LIMIT and LOG_LIMIT of 2 or less. No proof covers the bridge's quiesce yet, whose properties are checked
       as concurrent assertions in simulation only.
   * - Synthesis, layout and gate level
     - ``make synth``, ``make pnr``, ``make equiv`` and ``make gate`` were not run on this revision. The sequencer has
       not been laid out, the bridge units whose RTL changed have not been laid out again, and no gate-level drain test
       exists.

Checks outside CI
-----------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Check
     - Reason
   * - ``make synth``
     - Synthesis of the full design takes about six minutes and 2 GB. It is run by hand before a release.
   * - ``make pnr``
     - Layout of the seven units, each with its own synthesis, then the equivalence check and the gate-level test,
       takes about 21 minutes on eight cores and needs about 20 GB of disk. It is run by hand before a release.
   * - ``make model``
     - The protocol models run outside CI by design. The flush model with two clears takes about eight minutes and
       is run by hand after a change to the clear rules.
   * - ``make mutant-equiv``
     - The equivalence proofs of mutant rows 02, 30 and 45 take a few minutes each. They are run when the lines of
       those rows change.
   * - Quiesce model with two log IDs
     - The quiesce model run by ``make model`` keeps one log AWID. The run with two AWIDs, which lets bursts of
       different drains pass each other, takes about ten minutes and is run by hand after a change to the log rules.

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
