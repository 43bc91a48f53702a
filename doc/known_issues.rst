Known issues
============

Every failing test, missed target and feature not yet built is listed here with its reason. A test listed in
``dv/tests/known_issues.txt`` still runs in ``make test`` and is reported as ``XFAIL`` without failing the run. No
test is listed there in this revision.

Timing margin
-------------

``make synth`` meets 1,876 ps at the ASAP7 slow corner with +37 ps of setup slack on the netlist, and the tool's
layout estimate (wires, clock tree, port buffers) leaves +6 ps. The worst paths run from the flush rings into the
coalescing batch registers (``u_flush/.../u_ring/seq_done_q`` to ``u_batch/timer_q``). The margin is too thin to
expect a routed design to close without further work. The next steps are to take the join decision out of the batch
timer update and to register the ring's "head ready and not stale" flag. Slack also moves by up to about 100 ps
between runs, because synthesis spends spare time on area.

Checks not yet in CI
--------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Check
     - Reason
   * - ``make coverage``
     - One complete run took 22 minutes on a loaded machine, more than CI allows in this revision. It measured
       99.0% of lines and 98.6% of branches of ``rtl/`` and still ends in FAIL, because the RAM mapping testbench
       (``dv/unit/ram_map``) stops at its line 245 in the Verilator coverage build on seeds 1 to 3, while it passes
       in ``make test`` under the simulator. The cause has not been looked at. The test plan's cover points were
       not checked in that run because of the failed step.
   * - ``make mutants`` for the ingress, response router, registers and outbound
     - The rows of these units are caught by top-level tests, and each needs a harness build of its own, so the 22
       rows take longer than CI allows in this revision. Run by hand, rows 01, 03 and 04 were killed and row 02
       survived. Row 02 changes ``offset - HREG_GRP_BASE`` to ``offset + HREG_GRP_BASE`` in the ingress register
       decode, and only bits 6 to 0 of the result are used, which the two forms share, so the row is expected to be
       equivalent. The proof has not been run. The other rows have not been run.
   * - ``make synth``
     - Synthesis of the full design takes about four minutes and 2 GB. It is run by hand before a release.
   * - ``make model``
     - The protocol models run outside CI by design. The flush model with two clears takes about eight minutes and
       is run by hand after a change to the clear rules.

Not yet built
-------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Reason
   * - ``make pnr``
     - Place and route, equivalence of the routed netlist with the RTL, the gate-level top-level test and the
       start from unknown state in gate-level simulation are not written yet.
   * - Read held share
     - No test reports the share of reads held by the line table under write load, which the design review row on
       the line table asks for.
   * - Two-host read bandwidth
     - ``perf_reads`` measures four hosts reading. The two-host figure of the design review row on read buffer
       banking is not reported at the top level (the response router was measured at one beat per cycle per host
       port with two hosts in a unit-level run).
   * - Barrier compare range
     - A register operation's barrier is compared with the retire sequence by a wrap-safe compare that is valid
       over half the sequence range (256 retirements). An operation is released within a few cycles of its barrier
       being reached, so the range is not approached, but no assertion checks it.
