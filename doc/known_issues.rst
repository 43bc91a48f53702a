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
       100 ps between synthesis runs. After four passes of RTL fixes ``make synth`` gives +49 ps worst setup slack
       with no failing endpoint, +6 ps by the layout estimate, and 495 endpoints under 190 ps, most of them in the
       scheduler queues and the host ingress units. Every unit that was laid out met timing at both corners. The
       figures of every pass are in the synthesis document.
   * - Layout of the whole block
     - The whole block (555,280 cells) did not finish within an hour on this machine. Placement took 25 minutes and
       the run was stopped at 41 minutes during clock tree repair with 1 GB of memory left. The block is laid out
       unit by unit at full size instead.
   * - Layout of gdv_wr_tracker
     - Six of the seven units pass (every net routed, no router violation, no negative setup or hold slack at WC and
       BC). gdv_wr_tracker ends with router violations at the signal pins of the ``fakeregfile_128x64`` column whose
       pin edge is 0.2 um from an M5 VSS strap: 9 with one short on an earlier revision, 365 with two shorts on this
       one, so its timing was not extracted. The best run, with another placement seed on the earlier revision, left
       6 violations and met timing (WC setup +32 ps, BC hold +34 ps). The macro placement or the power grid must keep
       the pin edges clear of the straps.
   * - One call of ``make pnr``
     - The layout, equivalence and gate-level steps were run one at a time on this revision (``make pnr-unit`` per
       unit, ``make equiv``, ``make gate``), not as one call of ``make pnr``.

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
     - Layout of the seven units, each with its own synthesis, takes about an hour on this machine, and the
       equivalence check and the gate-level test that it runs afterwards about a quarter of an hour.
   * - ``make model``
     - The protocol models run outside CI by design. The flush model with two clears takes about eight minutes and
       is run by hand after a change to the clear rules.
   * - ``make mutant-equiv``
     - The equivalence proofs of mutant rows 02 and 30 take about four minutes each. They are run when the lines of
       those rows change.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Description
   * - Small reads
     - The read return leaves one idle cycle between read slots, so 32-byte reads, register reads and FLUSH_SYNC
       answers return at most half a beat per cycle on one host port, even with one host active.
   * - ``hin_wready`` path
     - ``hin_wready`` depends combinationally on the W buffer's write arbiter, which spans the four hosts. The path
       meets timing in synthesis, but it ends at a port with an output budget and is deeper than the other READY
       paths.
   * - Bounded proofs
     - The proof of the read side of the ordering point is bounded at depth 12, and the proof of the flush records at
       depth 8. The read-side invariants are checked in simulation only.
   * - Coverage waiver
     - The default arm of the MSI-X field decode (``gdv_regs_host.sv``, line 241) is waived as unreachable, but the
       coverage run reports it hit once per test in host 0. The cause has not been traced.
   * - Scoreboard sequence wrap
     - The scoreboard matches a record to the oldest flush with its sequence number, so more than 65,536 flushes of
       one group with no record between them would be matched wrongly. No test does this.
   * - Flush unit testbench
     - Its per-cycle task is expanded at about 140 call sites, which makes the coverage build of that testbench
       large, so the coverage build turns off gate optimization for it.
   * - RTL style
     - About 20 comments are capitalized sentences, several widths and fields in ``gdv_regs_host``, ``gdv_regs_apb``
       and ``gdv_outbound_port`` are literal numbers, ``gdv_mem_sched`` has an unused ``host_link_up`` input and
       ``gdv_host_ingress`` an unused ``HOST`` parameter, and pipeline stages are marked by prefixes in some units
       and suffixes in others.
   * - Protocol model counterexamples
     - The counterexamples of the protocol models became directed cases in the unit testbenches, not files in
       ``dv/tests/cases``.
