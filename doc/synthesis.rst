Synthesis
=========

The full-size block (four hosts, 256 write trackers, 128 read trackers) is synthesized for the ASAP7 slow corner
against its one clock, ``clk``, at 1,876 ps (533 MHz). Logic is optimized across unit borders, and the cells are then
grouped back into the modules of the RTL, so the area of each unit can be read from the netlist. The RAM wrappers are
replaced by their ASAP7 mappings and every other source comes from the RTL file lists, so a run always takes the RTL as
it stands.

Running
-------

``make synth`` runs synthesis and writes the netlist, the log and the reports below to ``build/synth/``. The commands
and the tool versions are kept in ``tools/`` (see its README). ``FLOW_HOME`` must name the OpenROAD flow scripts,
whose ASAP7 platform supplies the libraries. A run takes about three minutes and 2 GB on eight threads.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - File
     - Contents
   * - ``slack.rpt``
     - Worst and total negative setup slack at 1,876 ps
   * - ``paths.rpt``
     - The ten worst setup paths, cell by cell
   * - ``endpoints.rpt``
     - Every failing endpoint with its slack and startpoint
   * - ``margin.rpt``
     - The count of endpoints with a slack under 190 ps, then each of them with its slack and startpoint
   * - ``groups.rpt``
     - The worst path of each failing pair of start and end register groups
   * - ``estimate.rpt``
     - The latest paths once layout buffers and the clock tree are estimated
   * - ``area.rpt``
     - Cells and area by unit
   * - ``cells.rpt``
     - Cell usage by module
   * - ``gdv_top.v``
     - The netlist

The target fails, rather than passing with a partial result, when ``FLOW_HOME`` is unset or a Liberty file is
missing, when ``syn/asap7.f`` has fallen behind ``rtl/gdv.f`` or ``rtl/common.f``, when a constraint does not apply or
leaves a register unclocked, when a report is missing or lacks its section, and when a macro of the RAM mapping is
absent from the netlist. A negative slack is reported and does not fail the target.

Libraries and cells
-------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Setting
   * - Corner
     - Platform corner WC: SS NLDM tables at 0.63 V and 100 C
   * - Standard cells
     - ``asap7sc7p5t`` RVT libraries AO, INVBUF, OA, SEQ and SIMPLE
   * - Cells not used
     - ``*x1p*_ASAP7*``, ``*xp*_ASAP7*``, ``SDF*`` and ``ICG*``, as in the platform configuration
   * - Macros
     - ``fakeregfile_64x64``, ``fakeregfile_128x64`` and ``fakeram7_256x256``, read last

The macro libraries are characterized at one corner only (0.218 ns from clock to read data, 0.050 ns setup), and these
figures are used at the slow corner as well.

RAM mapping
-----------

``syn/asap7.f`` is the RTL file list with ``rtl/asap7/`` in place of the two behavioural RAM wrappers. The mapped
wrappers keep the module names and ports and tile the platform macros by width and depth. An array of 4,096 bits or
fewer stays in flops.

.. list-table::
   :header-rows: 1
   :widths: 22 22 26 30

   * - Memory
     - Wrapper and shape
     - Macros
     - Notes
   * - W buffer
     - 1R1W, 64 x 576
     - 9 ``fakeregfile_64x64``
     - Write mask tied high
   * - Write tracker state
     - 1R1W, 256 x tracker state, two copies
     - 4 ``fakeregfile_128x64``, two in depth per copy
     - The second copy gives drop retires a read port of their own
   * - Read buffer, per bank
     - Single port, 256 x 512
     - 2 ``fakeram7_256x256`` in width
     - Two banks, four macros in all

Every macro returns read data one cycle after the read, as the behavioural wrappers do. Read data is defined only in
that cycle, so a unit must take it then and never rely on it holding. A read of a 1R1W row in the cycle it is written
is undefined, and so is the output of a single-port macro after a write. The simulation models in ``dv/macros/``
return unknown values in these cases. The unit testbench ``dv/unit/ram_map`` runs each mapped wrapper beside its
behavioural model on random traffic, including a flop-sized array and shapes that leave part of a macro unused.

Constraints
-----------

``syn/gdv.sdc`` holds one clock and the port budgets. It has no timing exception.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Constraint
     - Value
   * - ``clk``
     - 1,876 ps
   * - Data inputs
     - 375 ps maximum and 20 ps minimum input delay, driven by ``BUFx2_ASAP7_75t_R``
   * - Outputs
     - 375 ps maximum and -20 ps minimum output delay
   * - ``rst_n``
     - No delay. The reset is asynchronous and its tree is only built at placement, so only data pins are timed

Results
-------

Synthesis was run twice on the complete design. The first run found the failing paths below, which were then
fixed in the RTL by registering decodes and picks, holding queue heads in registers and precomputing flags, and
the second run meets the clock.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Result
     - First run
     - Second run
   * - Worst setup slack, netlist timed with fan-out wire loads and no buffering
     - -196 ps
     - +37 ps
   * - Total negative slack, same timing
     - -170,804 ps over 3,713 endpoints
     - 0
   * - Worst setup slack, with layout buffers and clock tree estimated
     - +1 ps
     - +6 ps
   * - Cells, of which registers
     - 542,756, 118,572
     - 556,472, 121,296
   * - Cell area including macros
     - 94,399 um2
     - 96,361 um2

The netlist timing leaves nets of high fan-out unbuffered, because the router repairs them, and so it is pessimistic.
The estimate buffers them and adds a clock tree. The worst path of the second run goes from the flush rings'
completed sequence (``u_flush/.../u_ring/seq_done_q``) to the coalescing batch timer (``u_batch/timer_q``). Slack
moves by up to about 100 ps between runs, because synthesis spends spare time on area.

.. list-table:: Area by unit, second run
   :header-rows: 1
   :widths: 40 15 20 25

   * - Unit
     - Instances
     - Cells
     - Area (um2)
   * - gdv_resp_route
     - 1
     - 163,972
     - 35,479
   * - gdv_wr_tracker
     - 1
     - 144,717
     - 22,194
   * - gdv_regs
     - 1
     - 63,652
     - 11,043
   * - gdv_host_ingress
     - 4
     - 60,405
     - 9,409
   * - gdv_outbound
     - 1
     - 46,410
     - 6,763
   * - gdv_mem_sched
     - 1
     - 29,363
     - 6,520
   * - gdv_flush
     - 1
     - 23,091
     - 3,560
   * - top level and reset synchronizer
     - 1
     - 24,862
     - 1,394

Failing paths of the first run
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Path
     - Slack
     - Fix
   * - Read buffer status select after the bank arbiter
     - -196 ps
     - The granted row is registered with the macro read and the status is selected a cycle later
   * - Read return pick over 64 slots
     - -162 ps
     - The pick is registered as a one-hot and the slot fields are selected by AND-OR
   * - APB address decode to the window registers
     - -106 ps
     - The decode is registered in the setup phase, and reads take one wait state
   * - Memory AW issue into the W buffer ring counters
     - -99 ps
     - Queue heads are held in registers and the grant selects precomputed sums
   * - Ordering-point admission through the reservation sums
     - -92 ps
     - Admission flags are kept in registers that already count the segment in stage 2
   * - W buffer read address into the macro pins
     - -63 ps
     - The read address runs from a register of its own
   * - Scheduler weights into the deficit compare
     - -55 ps
     - The quantum and refill limit are registered
   * - Tracker free list behind the retire head
     - -51 ps
     - The head's mark and link move with the head, and frees enter the list a cycle later
   * - Outbound window lookup
     - -51 ps
     - The size is stored as a mask, and the compare is made when the request arrives
   * - Fault event counters
     - -28 ps
     - The events are registered before the saturating increments

Timing margin
~~~~~~~~~~~~~

Because slack moves by up to about 100 ps between runs, a path that meets the clock by less than 10% of the period
(190 ps) after synthesis is treated as failing and fixed in the RTL. The clock is not relaxed, and the constraints
still hold no timing exception. The figures below come from five runs of ``make synth`` on the full design: the RTL
before this work and after each of four sets of fixes. In the first three runs the count of endpoints under 190 ps
was read from an endpoint report with that bound, taken in the same runs. The target now writes that report itself
(``margin.rpt``).

.. list-table::
   :header-rows: 1
   :widths: 24 15 15 15 15 16

   * - Result
     - Before
     - First pass
     - Second pass
     - Third pass
     - Fourth pass
   * - Worst setup slack after synthesis
     - -129 ps
     - -158 ps
     - -37 ps
     - +74 ps
     - +49 ps
   * - Total negative slack after synthesis
     - -4,243 ps over 132 endpoints
     - -730 ps over 16 endpoints
     - -37 ps over 1 endpoint
     - none
     - none
   * - Worst setup slack by the layout estimate
     - +21 ps
     - +6 ps
     - +10 ps
     - +10 ps
     - +6 ps
   * - Endpoints with a slack under 190 ps
     - 2,027
     - 2,843
     - 2,196
     - 872
     - 495
   * - Cells and cell area including macros
     - 557,863 and 96,949 um2
     - 559,348 and 97,225 um2
     - 559,056 and 97,217 um2
     - 561,543 and 97,591 um2
     - 566,315 and 98,034 um2

.. list-table:: Paths fixed
   :header-rows: 1
   :widths: 34 12 54

   * - Path
     - Slack before
     - Fix
   * - Memory AW arbitration (``u_aw_drr/deficit_q``) into the W queue and the AW queue heads
     - -129 ps
     - The refilled deficit (deficit plus quantum) is held in a register, so no adder precedes the payment compares.
       The next deficit and sum are picked from finished values by AND-OR selects. The W queue takes an issued
       segment one cycle after its grant, and the registered segment counts toward the W queue limit. A queue head
       loads on every pop, whether or not data follows.
   * - Flush ring completion (``u_ring/seq_done_q``) into the coalescing batch timer and record
     - -81 ps
     - The ring registers the state of the head it will hold in the next cycle (ready, stale, epoch error, entry and
       sequence), and the batch forms its outcomes with and without a join, which then only selects. A flush
       therefore completes one cycle after its epoch goes idle.
   * - Firmware W route (``u_fw/u_route/rd_ptr_q``) into the host port W register
     - -44 ps
     - The route queue holds its head in a register.
   * - Register queue of a host (``u_host/u_queue/rd_ptr_q``) into the fault queue and the register response
     - +52 ps in the first pass
     - The register queue holds its head in a register.
   * - Read return entry (``u_return/queue_rd_ptr_q``) into the R data register
     - +16 ps
     - The data of a stale beat is cleared behind the R data register, from a stale flag loaded with it.
   * - Host link state into the flush ring head and clear registers
     - +90 ps in the first pass
     - The ring takes the link state from its registered stale mark, one cycle late. A flush that completes in the
       first cycle of a link-down still writes no record and sends no answer, because the batch and the response
       port drop it.

These changes add one cycle to the flush latency. With GRP_COALESCE 0 and the outbound master idle, perf_flush_latency
measured the record AW 6 cycles and the FLUSH_SYNC R 9 cycles after the last covered memory B.

.. list-table:: Endpoints under 190 ps after the second pass
   :header-rows: 1
   :widths: 60 20 20

   * - Start and end registers
     - Endpoints
     - Worst slack
   * - Firmware R of one host port (``fake_r_valid_q``) into the read count of another (``rd_outstanding_q``)
     - 6
     - -37 ps
   * - Tracker stage 2 (``s2_seg_q``) into the AR queue entries (``u_ar_queue/body_q``)
     - 1,540
     - +11 ps
   * - AR queue head through the read arbitration into the AR queue head and pointers
     - 96
     - +24 ps
   * - Outbound lookup issue register (``u_rd_lookup/issue_q``, ``u_wr_lookup/issue_q``) into the lookup entries
     - 194
     - +72 ps
   * - Read tracker free list pushes (``u_rd_pool/push_valid_q``) into the list
     - 14
     - +110 ps
   * - W buffer write arbiter (``u_wbuf/u_arb/credit_q``) into the ingress W path and stream
     - 10
     - +129 ps
   * - AW queue head through the write arbitration into the W issue register and memory AW register
     - 5
     - +135 ps
   * - Window and outbound enables (``u_apb/win_en_q``, ``u_apb/out_en_q``) into ingress and outbound lookup
     - 37
     - +140 ps
   * - Host link state into the register response, the batch record and the ingress W path
     - 291
     - +144 ps
   * - Write order tracker state (``u_wr_order/inflight_q``) into its links
     - 3
     - +177 ps

The latest path by the layout estimate after the second pass runs from the ingress stream output
(``u_stream/out_q``) to the held-read counter of the tracker (``u_held_reads/count_ahead_q``), with 10 ps to spare.

.. list-table:: Paths fixed in the third pass
   :header-rows: 1
   :widths: 34 12 54

   * - Path
     - Slack before
     - Fix
   * - Firmware R of one host port into the read count of another
     - -37 ps
     - The firmware R merge forms its load from the requests rather than from the arbiter's grant. The read count
       of a host port forms both steps from its register, and the R ready only selects one.
   * - Tracker stage 2 into the AR queue entries
     - +11 ps
     - The scheduler queue has one body slot more than it can hold, and the free slot under the write pointer
       takes the push data in every cycle. No push or pop reaches a storage write enable.
   * - AR queue head through the read arbitration into the AR queue head and pointers
     - +24 ps, then -18 ps
     - The arbiter registers, for every possible cost, whether the deficit and the refilled deficit can pay it. The
       head cost then selects a registered result instead of starting a compare. Every push moves the write
       pointer of a scheduler queue, so the pop reaches only the read pointer.
   * - Outbound lookup issue register into the lookup entries
     - +72 ps
     - The window ring of each id writes its free slot in every cycle, and the entry counts form both steps ahead
       of the issue and the completion.

None of these changes moves a cycle at the ports. A run between the two last sets of fixes (-18 ps, -321 ps over 28
endpoints, 691 endpoints under 190 ps) showed the AR queue head path as the worst once the other three were fixed.
After the third pass the worst endpoint after synthesis is the read tracker free list (``u_rd_pool/push_valid_q``
into ``list_q``, +74 ps). The count of 872 includes paths that earlier runs placed above 190 ps, for example the
read return entry into the R data register (228 endpoints, +160 ps) and the APB window registers (256 endpoints,
+188 ps), because synthesis slack moves between runs. The outbound write lookup issue register into itself stays at
+154 ps (67 endpoints). The latest path by the layout estimate is the same as after the second pass, with 10 ps to
spare.

The read slots were then made to return out of order, and a run on that RTL gave -35 ps at the read tracker free list
(7 endpoints, 3,069 under 190 ps). The fourth pass works out a freed tracker's list slot when the free is registered,
so no adder sits ahead of the list entry enables. The fourth-pass run is of the RTL of this revision. Its worst
endpoint is the AW queue head of a host (``u_sched/g_host[1].u_aw_queue/head_q``, +49 ps), and 285 of the 495
endpoints under 190 ps are in the scheduler and 171 in the host ingress units.

Equivalence and gate level
--------------------------

Before a release, ``make pnr`` proves each routed netlist equal to the RTL and simulates the synthesized block at gate
level. Both checks can be run alone, as ``make equiv`` and ``make gate``, and neither is part of CI. ``FLOW_HOME``
must be set for both.

Equivalence
~~~~~~~~~~~

The equivalence checker compares a netlist with a reference read from the RTL of ``syn/asap7.f``, in which the RAM
macros stay black boxes and are compared at their pins. The proof is sequential and one way. Every state in which the
netlist can power up must behave at the ports, cycle by cycle, as some state of the RTL. Registers are not paired one
to one, because synthesis may merge, copy or remove them. An unknown value in the RTL must be matched whatever value
it takes. A unit passes only on a proof. A difference, a refused input, or a search still open after an hour
(``EQUIV_WALL``, in seconds) fails the target.

The units are proved one at a time (gdv_host_ingress, gdv_wr_tracker, gdv_flush, gdv_mem_sched, gdv_resp_route,
gdv_outbound and gdv_regs), and the list can be changed with ``EQUIV_UNITS``. gdv_host_ingress is proved with
``HOST`` at its default of 0, as the layout builds it.

Synthesis for the check keeps every register in the polarity of the RTL and writes the design at its inner stages,
which guide the search (``SYNTH_SAME_POLARITY=1`` and ``SYNTH_STAGES``). Without other input, ``make equiv``
synthesizes each unit in this way and proves the result. The layout passes its routed netlists in ``PNR_NETLISTS``, a
list of unit=path pairs, and the stages of the synthesis behind each one in ``PNR_STAGES``, a list of unit=folder
pairs. That synthesis must have been run with both settings, or the proof will likely stay open. Netlist and reference
are made from one copy of ``rtl/``, taken when the check of a unit starts, because the sources may change during a
long run. Each unit leaves one line in ``build/equiv/results/``.

Gate level
~~~~~~~~~~

``make gate`` synthesizes the whole block as ``make synth`` does, or takes the netlist named by ``GATE_NETLIST``. The
netlist is simulated with the platform's RVT cell models and ``empty.v``, without timing, and with the macro models of
``dv/macros/``. It keeps the ports of gdv_top, with each packed array written as one vector of the same width, so the
harness needs no wrapper. Two checks are run.

.. list-table::
   :header-rows: 1
   :widths: 18 41 41

   * - Check
     - Run
     - Passes when
   * - Reset from unknown values
     - ``dv/gate/tb_gdv_gate_reset.sv`` in four states. Every register starts unknown, ``rst_n`` is held low for 8
       cycles and then released, and the inputs are held idle (valids low, readies high, links up, data zero).
     - Every VALID and READY output of the host, memory and firmware AXI ports, ``apb_pready`` and ``apb_pslverr``
       is known in the last cycle of reset and in each of the 16 cycles from the fourth after release. Data outputs
       may hold unknown bits beside a low VALID, so they are only counted.
   * - Top-level test
     - ``flush_record`` with seed 1, in the C++ harness built around the netlist without the bound checkers, in two
       states from random register values.
     - The test passes against the reference model. It writes a 4 KiB record through window 1, requests a flush of
       group 1, checks the record and the message, and then checks an empty flush behind it.

Results
~~~~~~~

The figures below come from one run of ``make equiv`` and one of ``make gate`` on synthesized netlists, with proofs on
two threads. Other jobs shared the machine, so the wall times are upper figures. No routed netlist has been checked
yet. A proof of the whole block as one unit (557,038 cells, four threads) ended after 34 minutes without an answer,
because no partner was found for the registers of the reset synchronizer and 4,780 others, so the units are proved
one at a time.

.. list-table::
   :header-rows: 1
   :widths: 30 18 14 18 20

   * - Check
     - Netlist
     - Cells
     - Result
     - Wall time
   * - Equivalence, gdv_host_ingress
     - Synthesized
     - 17,984
     - Proved
     - 32 s
   * - Equivalence, gdv_wr_tracker
     - Synthesized
     - 139,992
     - Proved
     - 326 s
   * - Equivalence, gdv_flush
     - Synthesized
     - 25,432
     - Proved
     - 40 s
   * - Equivalence, gdv_mem_sched
     - Synthesized
     - 31,649
     - Proved
     - 56 s
   * - Equivalence, gdv_resp_route
     - Synthesized
     - 167,493
     - Proved
     - 355 s
   * - Equivalence, gdv_outbound
     - Synthesized
     - 47,840
     - Proved
     - 67 s
   * - Equivalence, gdv_regs
     - Synthesized
     - 72,660
     - Proved
     - 264 s
   * - Reset from unknown values
     - Synthesized, whole block
     - 562,591
     - Passed
     - 22 s
   * - ``flush_record``, seed 1
     - Synthesized, whole block
     - 562,591
     - Passed
     - 3 s, after a build of 148 s

``make equiv`` took 24 minutes including the synthesis of every unit, and ``make gate`` took 9 minutes including 337
s of synthesis. Each check was also seen to fail when it should. A netlist of gdv_flush with one AND2 cell changed to
an OR2 was reported as different, and the reset testbench run on the RTL without asserting ``rst_n`` reported 12 of
the 22 control ports as unknown.

Layout
------

The synthesized netlist is placed and routed by the router under the stock OpenROAD flow scripts, on the ASAP7
platform, with the flow's own synthesis skipped. ``make pnr`` synthesizes each layout top with every register in
the polarity of the RTL, runs the flow to GDS in one call, prints the sign-off figures of the run and fails if any
of them misses. It then runs ``make equiv`` and ``make gate`` on the routed netlists. It runs outside CI, and
``FLOW_HOME`` must name the flow scripts.

The block is laid out unit by unit. The whole block (555,280 cells) was run first on four cores with a one-hour
limit, and was stopped after 41 minutes in clock tree synthesis, with placement alone having taken 25 minutes.
Each of the seven units (gdv_host_ingress, gdv_wr_tracker, gdv_flush, gdv_mem_sched, gdv_resp_route, gdv_outbound and
gdv_regs) is now synthesized at full size as its own top and laid out from the same settings and constraints, so its
ports take the budgets of the block's ports. The four host ingress instances are the same module, and one is laid
out. The top-level glue and the reset synchronizer are not laid out alone.

Every file of a run is kept under ``build/pnr/<unit>/``.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - File
     - Contents
   * - ``synth/<unit>.v``
     - Synthesized netlist, with its reports and the stages kept for the equivalence check
   * - ``flow.log``, ``wall.txt``
     - Log and wall time of the flow
   * - ``results/asap7/<unit>/base/6_final.v``
     - Routed netlist, without physical-only cells
   * - ``results/asap7/<unit>/base/6_final.def``, ``6_final.gds``
     - Routed layout
   * - ``reports/asap7/<unit>/base/6_signoff.rpt``
     - Worst setup and hold slack at each corner, unrouted nets, cell count and area
   * - ``logs/asap7/<unit>/base/5_2_route.json``
     - Detailed router metrics, including the violations left after the last iteration

The routed netlists are handed to the equivalence check and the gate-level test as ``PNR_NETLISTS``, a list of
``<unit>=<path>`` pairs, and the synthesis stages as ``PNR_STAGES``.

Settings
~~~~~~~~

``syn/config.mk`` holds the flow settings and uses only the flow's own variables. The layout reads the synthesis
constraints in ``syn/gdv.sdc`` and three scripts hooked into the flow.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Setting
     - Value
   * - Corners
     - ``WC`` (SS, 0.63 V, 100 C) and ``BC`` (FF, 0.77 V, 25 C), RVT cells, with the macro libraries in both lists
   * - Macros
     - LEF and Liberty views of ``fakeregfile_64x64``, ``fakeregfile_128x64`` and ``fakeram7_256x256``, 2 um halo.
       The fake macros have no GDS, so their cells may be empty in the merge
   * - Floorplan
     - Square core at 40% utilization with a 2 um margin, placement density 0.60
   * - Pins
     - Every track of M4 and M6 (horizontal edges) and of M5 and M7 (vertical edges)
   * - Hold repair
     - 10 ps margin at clock tree synthesis
   * - ``syn/untimed_reset.tcl``
     - Turns recovery and removal checks off at the floorplan and at global placement
   * - ``syn/reset_timing.tcl``
     - Turns them on again before clock tree synthesis and gives ``rst_n`` 375 ps maximum and 20 ps minimum input
       delay
   * - ``syn/layout_report.tcl``
     - Writes ``6_signoff.rpt`` after the final report

Reset pins are left untimed until placement has buffered the reset net, which reaches every register. Timed as one
unbuffered net, it fails recovery by hundreds of nanoseconds at the floorplan, and the floorplan repair then upsizes
gates all over the block for it. From clock tree synthesis to sign-off, recovery and removal are checked at both
corners. There is no timing exception.

A run passes when every signal net of two pins or more has a wire, the detailed router leaves no violation, and the
worst setup and hold slack are zero or more at both corners, timed with the parasitics extracted from the routed
layout. ``make pnr`` also fails when the flow stops or passes the one-hour limit of a unit, and when a report,
a corner or a figure is missing or cannot be read.

Results
~~~~~~~

Every unit was synthesized from the RTL as it stood at the time of its run and laid out once with the settings
above. The routed cell count leaves out tap and filler cells and includes the buffers and the clock tree added by
the flow. Slack is the worst over all paths at each corner after extraction. In every unit that reached sign-off,
every net was routed and the detailed router left no violation. The flow times were taken on a shared machine
under a heavy load, and are a guide only.

.. list-table:: Layout by unit
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Cells routed
     - Area (um2)
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - Flow, min (cores)
     - Result
   * - gdv_host_ingress
     - 17,984
     - 26,022
     - 3,162
     - +457
     - +50
     - +953
     - +18
     - 4.4 (2)
     - Pass
   * - gdv_wr_tracker
     - 139,992
     - not reached
     - not reached
     - not reached
     - not reached
     - not reached
     - not reached
     - 13.1 (4)
     - Fail
   * - gdv_flush
     - 25,432
     - 30,611
     - 4,302
     - +725
     - +67
     - +930
     - +25
     - 4.5 (2)
     - Pass
   * - gdv_mem_sched
     - 33,256
     - 55,557
     - 9,025
     - +241
     - +44
     - +761
     - +24
     - 14.1 (2)
     - Pass
   * - gdv_resp_route
     - 167,493
     - 221,097
     - 40,795
     - +251
     - +73
     - +928
     - +11
     - 23.8 (4)
     - Pass
   * - gdv_outbound
     - 47,553
     - 78,249
     - 9,169
     - +108
     - +75
     - +784
     - +21
     - 22.1 (2)
     - Pass
   * - gdv_regs
     - 71,876
     - 101,314
     - 13,738
     - +282
     - +84
     - +736
     - +39
     - 37.9 (2)
     - Pass

gdv_wr_tracker does not pass. The detailed router left 9 violations on M4 (one short to VSS, five metal spacing and
three end-of-line spacing), all at signal pins beside VSS shapes on the pin edge of two ``fakeregfile_128x64``
macros. Both macros stand in one column, whose pin edge lies 0.2 um from an M5 VSS strap, and the two macros of the
other columns were routed cleanly. Extraction refused the short, so the flow stopped before the final report and no
slack was measured. A further run with another seed for the flow (``OR_SEED`` 7) left 6 violations at the same
column, without a short, and reached sign-off with every net routed and +32 ps worst setup slack at WC.

Runs on this revision
---------------------

The fourth timing pass and the change that returns read slots out of order came after the layout, equivalence and
gate-level runs above, so every unit was laid out and checked again on the RTL of this revision, with the settings
above and three cores a run on a machine that was otherwise lightly loaded. The synthesis figures of this revision are
those of the fourth pass in the timing margin table.

.. list-table:: Layout and equivalence by unit, this revision
   :header-rows: 1

   * - Unit
     - Cells routed
     - Area (um2)
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - Flow, min
     - Layout
     - Equivalence
   * - gdv_host_ingress
     - 26,354
     - 3,245
     - +530
     - +61
     - +926
     - +21
     - 1.9
     - Pass
     - Routed netlist proved
   * - gdv_wr_tracker
     - not reached
     - not reached
     - not reached
     - not reached
     - not reached
     - not reached
     - 13
     - Fail
     - Synthesized netlist proved
   * - gdv_flush
     - 30,611
     - 4,302
     - +725
     - +67
     - +930
     - +25
     - 1.9
     - Pass
     - Routed netlist proved
   * - gdv_mem_sched
     - 46,894
     - 8,269
     - +331
     - +70
     - +840
     - +12
     - 3.3
     - Pass
     - Routed netlist proved
   * - gdv_resp_route
     - 220,742
     - 40,577
     - +218
     - +53
     - +916
     - +7
     - 14.5
     - Pass
     - Routed netlist proved
   * - gdv_outbound
     - 78,669
     - 9,214
     - +214
     - +62
     - +827
     - +18
     - 4.8
     - Pass
     - Routed netlist proved
   * - gdv_regs
     - 104,775
     - 14,044
     - +153
     - +76
     - +686
     - +37
     - 6.9
     - Pass
     - Routed netlist proved

gdv_wr_tracker again ends with router violations, 365 on this revision (194 metal spacing, 79 end-of-line spacing and
40 corner spacing on M4, and a few on M5 and V4, two of them shorts), around the same ``fakeregfile_128x64`` column.
Extraction refused the shorts, so no slack was measured. The best run of this unit remains the one with ``OR_SEED`` 7
above.

``make gate`` on the netlist of the fourth-pass synthesis passed both checks: the reset from unknown values and
``flush_record``.

These runs called the steps of ``make pnr`` one at a time: ``make pnr-unit`` for each unit, ``make equiv`` with the
routed netlists, and ``make gate``. One call of ``make pnr`` over the whole list has not been run.
