Synthesis
=========

The full-size block (four hosts, 256 write trackers, 128 read trackers) is synthesized for the ASAP7 slow corner
against its one clock, ``clk``, at 1,876 ps (533 MHz). Logic is optimized across unit borders, and the cells are then
grouped back into the modules of the RTL, so the area of each unit can be read from the netlist. The RAM wrappers are
replaced by their ASAP7 mappings and every other source comes from the RTL file lists, so a run always takes the RTL as
it stands. The drain sequencer, ``gdv_drain``, and the mirroring engine, ``gdv_mirror``, are synthesized as a second
and a third top with the same libraries and constraints.

Running
-------

``make synth`` synthesizes ``gdv_top``, ``gdv_drain`` and ``gdv_mirror`` in turn (``SYNTH_TOPS``), and writes the
netlist, the log and the reports below for each top to ``build/synth/<top>/``. The commands and the tool versions are
kept in ``tools/`` (see its README). ``FLOW_HOME`` must name the OpenROAD flow scripts, whose ASAP7 platform supplies
the libraries. On the RTL of commit c98be27 a run of the three tops took 132 s on three threads.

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
   * - ``<top>.v``
     - The netlist

The target fails, rather than passing with a partial result, when ``FLOW_HOME`` is unset or a Liberty file is
missing, when ``syn/asap7.f`` has fallen behind ``rtl/gdv.f`` or ``rtl/common.f``, when a constraint does not apply or
leaves a register unclocked, when a report is missing or lacks its section, and when a macro of the RAM mapping is
absent from the netlist of ``gdv_top``, or ``fakeregfile_64x64`` from that of ``gdv_mirror`` or ``gdv_mirror_fork``.
The target fails if any top fails. A negative slack is reported and does not fail the target.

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
   * - Link W buffer of the mirroring engine
     - 1R1W, 16 x 576
     - 9 ``fakeregfile_64x64``
     - Write mask tied high, 16 of the 64 rows used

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

The figures below are those of one run of ``make synth`` on the RTL of commit c98be27. The sequencer and the engine
have the same RTL there as on commit 8407eef, and their figures are the same as on that commit.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Result
     - gdv_top
     - gdv_drain
     - gdv_mirror
   * - Worst setup slack, netlist timed with fan-out wire loads and no buffering
     - +15.7 ps
     - +143.2 ps
     - +70.5 ps
   * - Endpoints with negative slack, same timing
     - 0
     - 0
     - 0
   * - Total negative slack, same timing
     - 0
     - 0
     - 0
   * - Worst setup slack, with layout buffers and clock tree estimated
     - +25 ps
     - +45 ps
     - +117 ps
   * - Endpoints with a slack under 190 ps
     - 557
     - 2
     - 4
   * - Cells, of which registers
     - 572,232, 125,992
     - 7,308, 2,210
     - 166,209, 43,452
   * - Cell area including macros
     - 99,151 um2
     - 1,135 um2
     - 26,506 um2

``gdv_top`` meets the clock after synthesis on this commit. Its worst path runs in the response router, from the
picked slot register of host 1's read order table (``u_route/g_host[1].u_order/picked_q``) to its pick register
(``pick_onehot_q``), whose RTL has not changed since release 1.0. The flush unit's batch record register, which
missed the clock by 16.7 ps on commit d9915e8, has no endpoint under 190 ps. The full-size block is not laid out.
Laid out alone, every unit meets timing at both corners (see Layout).

``gdv_mirror`` meets the clock after synthesis. The overlap table of its overlap check (``u_hazard``) was timed with
extra path reports in a run of the same script by hand on the same RTL. The stage 1 compare into the stage-2 match
register (``stage2_match_q``) has +836 ps from the table and +969 ps from the stage-1 AW, and +764 ps through the
stage's load enable, which starts at a ring count of the completion unit. The stage 2 reduction of the match register
and the issue decision after it have +246 ps at worst, into the MIRROR_HELD counter. The table therefore keeps its two
stages. The engine's worst path is described under Timing margin.

The netlist timing leaves nets of high fan-out unbuffered, because the router repairs them, and so it is pessimistic.
The estimate buffers them and adds a clock tree. In ``gdv_top`` its latest path runs from the stream output
register of host 2's ingress (``u_stream/out_q``) to the held-read count of the ordering point
(``u_tracker/g_host[2].u_held_reads/count_ahead_q``). In ``gdv_drain`` it runs from
the sequencer state (``u_seq/state_q``) to its next count register (``u_seq/count_next_q``). Slack moves between
revisions of the RTL, also on paths whose RTL has not changed, because synthesis spends spare time on area.

.. list-table:: Area by unit, gdv_top, commit c98be27
   :header-rows: 1
   :widths: 40 15 20 25

   * - Unit
     - Instances
     - Cells
     - Area (um2)
   * - gdv_resp_route
     - 1
     - 164,889
     - 35,512
   * - gdv_wr_tracker
     - 1
     - 143,591
     - 22,486
   * - gdv_regs
     - 1
     - 64,301
     - 11,156
   * - gdv_host_ingress
     - 4
     - 66,612
     - 10,656
   * - gdv_mem_sched
     - 1
     - 32,111
     - 6,944
   * - gdv_outbound
     - 1
     - 46,543
     - 6,789
   * - gdv_flush
     - 1
     - 25,928
     - 3,971
   * - top level and reset synchronizer
     - 1
     - 28,257
     - 1,638

.. list-table:: Area by unit, gdv_drain, commit d9915e8
   :header-rows: 1
   :widths: 40 15 20 25

   * - Unit
     - Instances
     - Cells
     - Area (um2)
   * - gdv_drain_log
     - 1
     - 4,550
     - 763
   * - gdv_drain_seq
     - 1
     - 850
     - 166
   * - gdv_drain_regs
     - 1
     - 643
     - 120
   * - gdv_drain_trigger
     - 1
     - 184
     - 28
   * - top level and reset synchronizer
     - 1
     - 1,081
     - 57

.. list-table:: Area by unit, gdv_mirror, commit 8407eef
   :header-rows: 1
   :widths: 40 15 20 25

   * - Unit
     - Instances
     - Cells
     - Area (um2)
   * - gdv_mirror_join, with its four rings
     - 1
     - 91,544
     - 13,431
   * - gdv_mirror_hazard
     - 1
     - 60,611
     - 8,879
   * - gdv_mirror_fork, with the link W buffer macros
     - 1
     - 9,290
     - 3,656
   * - gdv_mirror_regs
     - 1
     - 546
     - 96
   * - top level, AR slice, R slice and reset synchronizer
     - 1
     - 4,218
     - 446

Timing margin
~~~~~~~~~~~~~

Because slack moves between runs, a path that meets the clock by less than 10% of the period (190 ps) after
synthesis is treated as failing and fixed in the RTL. The clock is not relaxed, and the constraints still hold no
timing exception. Before release 1.0 four passes of RTL fixes took the count of such endpoints from 2,027 to 495, and
taking the host W ready from the host's own registers took it to 321 at release 1.0 (commit 714ac40). The fixes
register decodes and picks, hold queue heads in registers, keep precomputed sums and payment flags in the deficit
arbiters, form both steps of a counter ahead of a late select, and let queue storage take push data in every cycle.
The count was 324 on commit 1ccb099, all in ``gdv_top``, and 513 on commit d9915e8, with 2 in the sequencer. The
mirroring engine added 4 on commit 8407eef. On commit c98be27 ``gdv_top`` has 557, none of which has been fixed yet.

.. list-table:: Endpoints under 190 ps, commit c98be27
   :header-rows: 1
   :widths: 60 20 20

   * - Start and end registers
     - Endpoints
     - Worst slack
   * - Picked slot of a read order table into its pick register (``u_route/g_host[1].u_order``)
     - 15
     - +15.7 ps
   * - Arriving read tracker of the response router (``arrive_tracker_a1``) into the read buffer and the read return
     - 22
     - +34 ps
   * - Read return queue pointer (``u_return/queue_rd_ptr_q``) into the host R data register
     - 256
     - +84 ps
   * - Outbound B queue pointer into the firmware fault register and the write lookup entry count
     - 40
     - +96 ps
   * - Read tracker pool pointer of the ordering point into the scheduler's AR queues and the router's read table
     - 62
     - +119 ps
   * - Ingress stream output register into the held-read count of the ordering point
     - 3
     - +147 ps
   * - Input ``host_link_up`` into the outbound port's job queue (``u_job/mem_q``)
     - 124
     - +164 ps
   * - Window enables (``u_apb/win_en_q``) into the ingress stream entry register
     - 34
     - +165 ps
   * - Write tracker pool pointer into the write order head mark
     - 1
     - +188 ps
   * - Sequencer state (``u_seq/state_q``) into its next count register, ``gdv_drain`` on commit 8407eef
     - 2
     - +143 ps
   * - Link queue count of a completion ring (``u_join/g_ring[1].u_ring/queue_count_q``) into the top bits of the
       MIRROR_HELD counter (``u_regs/held_q``), ``gdv_mirror`` on commit 8407eef
     - 4
     - +70 ps

Most of these paths lie in RTL that has not changed since release 1.0, and their slack moves from run to run, as
the read order pick shows, which was at +19 ps on commit 1ccb099 and absent on commit d9915e8. The paths from
``host_link_up`` into the flush unit, 185 endpoints on commit d9915e8, have no endpoint under 190 ps on commit c98be27.

In the mirroring engine, the ring's link queue count decides whether a link B matches a queued write, and an error B
that matches breaks the mirror in the same cycle. The break clears the sync flag to the overlap check, which forms the held flag from it and the stage-2 overlap,
and synthesis feeds the held flag into the carry chain of the 32-bit counter. The worst path passes 30 cells. A trial
that kept the next count and the full flag of MIRROR_HELD in registers was not kept. Synthesis again merged the late
flag into the carry of the increment (+124 ps at the top bit of the next count), and endpoints of the completion
unit's outstanding count and of the MIRROR_MISSED counter moved under 190 ps, 9 endpoints in all.

Equivalence and gate level
--------------------------

Before a release, ``make pnr`` proves each routed netlist equal to the RTL and simulates the synthesized bridge, drain
sequencer and mirroring engine at gate level. Both checks can be run alone, as ``make equiv`` and ``make gate``, and
neither is part of CI. ``FLOW_HOME`` must be set for both.

Equivalence
~~~~~~~~~~~

The equivalence checker compares a netlist with a reference read from the RTL of ``syn/asap7.f``, in which the RAM
macros stay black boxes and are compared at their pins. The proof is sequential and one way. Every state in which the
netlist can power up must behave at the ports, cycle by cycle, as some state of the RTL. Registers are not paired one
to one, because synthesis may merge, copy or remove them. An unknown value in the RTL must be matched whatever value
it takes. A unit passes only on a proof. A difference, a refused input, or a search still open after an hour
(``EQUIV_WALL``, in seconds) fails the target.

The units are proved separately, two at a time (``EQUIV_JOBS``), and the list can be changed with ``EQUIV_UNITS``. It
holds the units of the bridge, the sequencer and the four units of the mirroring engine that are laid out. The
engine's units take their reset from the engine's synchronizer at their ports, so they are proved one way like the
bridge's units.
Before release 1.0, a proof of the whole block as one unit (557,038 cells) ended after 34 minutes without an answer,
because no partner was found for the registers of the reset synchronizer and 4,780 others.

``gdv_drain`` holds its own reset synchronizer, whose last register drives the clears of every other register. With
registers free, the checker finds no partner for that register and stops without an answer, on ``gdv_drain`` and on
a small block of one synchronizer and one counter alike. The sequencer is therefore proved register by register
(``EQUIV_PAIRED_UNITS``), with clocks and clears required to come through buffers from one input or synchronizer.
Each register may hold the complement of its partner, because the ASAP7 registers with asynchronous reset have only
an inverted output. This claim is stricter than the one-way proof, since every register must match one register of
the RTL from power-up on.

Synthesis for the check keeps every register in the polarity of the RTL and writes the design at its inner stages,
which guide the search (``SYNTH_SAME_POLARITY=1`` and ``SYNTH_STAGES``). Without other input, ``make equiv``
synthesizes each unit in this way and proves the result. The layout passes its routed netlists in ``PNR_NETLISTS``, a
list of unit=path pairs, and the stages of the synthesis behind each one in ``PNR_STAGES``, a list of unit=folder
pairs. Netlist and reference are made from one copy of ``rtl/``, taken when the check of a unit starts, because the
sources may change during a long run. Each unit leaves one line in ``build/equiv/results/``.

Gate level
~~~~~~~~~~

``make gate`` synthesizes ``gdv_top``, ``gdv_drain`` and ``gdv_mirror`` as ``make synth`` does, or takes the
netlists named by ``GATE_NETLIST``, ``GATE_DRAIN_NETLIST`` and ``GATE_MIRROR_NETLIST``. The netlists are simulated
with the platform's RVT cell models and ``empty.v``, without timing, and with the macro models of ``dv/macros/``. Each
keeps the ports of its top, with each packed array written as one vector of the same width, so the testbench top needs
no wrapper, and only the three packages are read from ``rtl/``. The netlists were synthesized apart, so a module of the
sequencer or engine netlist that an earlier netlist also defines is renamed in a copy of it. On the RTL of commit
44140c6 these are the reset synchronizer and the APB access block, in both. The target fails if a module is still
defined twice. Four checks are run.

.. list-table::
   :header-rows: 1
   :widths: 18 41 41

   * - Check
     - Run
     - Passes when
   * - Reset from unknown values
     - ``dv/gate/tb_gdv_gate_reset.sv`` in four states, with the sequencer driving the bridge's quiesce request and
       status index and the engine between the bridge's memory port and the fabric. Every register starts unknown,
       ``rst_n`` is held low for 8 cycles and then released, and the inputs are held idle (valids low, readies high,
       links up, ``mirror_link_up`` and ``pwr_fail_n`` high, data zero).
     - Every VALID and READY output of the host, memory, firmware, log and link AXI ports, on both sides of the
       engine, the three ``apb_pready`` and ``apb_pslverr``, the quiesce request and acknowledge, ``drain_done``,
       ``drain_ok``, ``drain_irq`` and ``mirror_irq`` are known in the last cycle of reset and in each of the 16
       cycles from the fourth after release. Data outputs, the B and R responses among them, may hold unknown bits
       beside a low VALID, so they are only counted.
   * - Bridge test
     - ``flush_record`` with seed 1, in the C++ harness built around the three netlists without the bound checkers,
       in two states from random register values (``GATE_TESTS``).
     - The test passes against the reference model. It writes a 4 KiB record through window 1, requests a flush of
       group 1, checks the record and the message, and then checks an empty flush behind it.
   * - Drain test
     - ``drain_load`` with seed 1, in the same harness.
     - The test passes. Four hosts write back-to-back 256-byte bursts, the power-fail warning starts a drain, and the
       test checks the quiesce, the log burst and its B, ``drain_done`` and ``drain_ok``, the registers in DONE, every
       write accepted before the drain point in the snapshot, and the release.
   * - Mirroring test
     - ``mirror_smoke`` with seed 1, in the same harness.
     - The test passes against the reference model. With the engine in SYNC, each host writes persistent 256-byte
       and 40-byte bursts through four windows and a plain burst through a fifth, and requests a flush. Every
       persistent write must be answered OKAY only after its fabric and link B, and every flush must succeed. Both
       images must hold every persistent write, the partner image no plain byte, and the two images the same bytes.
       The link must carry one burst for each persistent fabric burst, and the engine must end in SYNC with nothing
       outstanding and its counters and status at zero.

Each check was seen to fail when it should. Before release 1.0, a netlist of gdv_flush with one AND2 cell changed to
an OR2 was reported as different, and the reset testbench run on the RTL without asserting ``rst_n`` reported 12 of
the 22 control ports of the bridge as unknown. On commit 1ccb099 a routed netlist of gdv_drain with one AND2 cell of
its sequence changed to an OR2 was reported as different. On commit d9915e8 the same change to another AND2 cell of
the sequence left the checker without an answer (a difference at ``apb_prdata[0]`` among registers that it could not
pair), and the unit failed. Run on the synthesized netlists of commits 1ccb099 and d9915e8 without asserting
``rst_n``, the reset testbench reported 25 of the 32 ports as unknown each time, among them 6 of the 9 ports of the
sequencer. With the engine added, on the netlists of commit 376cd7c, the same run reported 35 of the 48 ports as
unknown, among them 10 of the 16 ports of the engine.

Results
^^^^^^^

One run of ``make gate`` on commit c98be27 passed every check (``GATE_JOBS=3``). It took the netlists of ``make
synth`` on the same commit (``GATE_NETLIST``, ``GATE_DRAIN_NETLIST`` and ``GATE_MIRROR_NETLIST``) and took 14 minutes
19 seconds in all, while the CI targets ran on the same machine. The harness took 188 s to build.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Check
     - Wall time
     - Figures
   * - Reset from unknown values
     - 25 s
     - 59 data outputs held unknown bits, 6,284 bits in all
   * - ``flush_record``
     - 68 s
     - None
   * - ``drain_load``
     - 503 s
     - 479 cycles from trigger to acknowledge and 725 to done
   * - ``mirror_smoke``
     - 67 s
     - 32 mirrored bursts and 80 link W beats

The drain and mirroring figures are the same as those of the RTL on the same commit, in the top-level harness with
the bound checkers. The simulator builds the gate-level harness as a slower program, because the 24 GB of memory of
the machine do not hold its faster build, and the tests run 26 to 42 times longer than on the RTL of commit 8407eef,
where ``flush_record`` took 2 s and ``drain_load`` 12 s.

Layout
------

The synthesized netlist is placed and routed by the router under the stock OpenROAD flow scripts, on the ASAP7
platform, with the flow's own synthesis skipped. ``make pnr`` synthesizes each layout top with every register in
the polarity of the RTL, runs the flow to GDS in one call per unit, prints the sign-off figures of each run and fails
if any of them misses. It then runs ``make equiv`` and ``make gate`` on the routed netlists. It runs outside CI, and
``FLOW_HOME`` must name the flow scripts.

The bridge is laid out unit by unit, because it holds over half a million cells. A run of the whole bridge on four
cores was stopped before release 1.0 after 41 minutes in clock tree synthesis, with placement alone having taken 25
minutes. Each of the seven units (gdv_host_ingress, gdv_wr_tracker, gdv_flush, gdv_mem_sched, gdv_resp_route,
gdv_outbound and gdv_regs) is synthesized at full size as its own top and laid out from the same settings and
constraints, so its ports take the budgets of the block's ports. The four host ingress instances are the same module,
and one is laid out. The top-level glue and the bridge's reset synchronizer are not laid out alone. The drain
sequencer is small and is laid out whole, with its own reset synchronizer, as an eighth unit. The mirroring engine
holds 166,209 cells and is laid out unit by unit in the same way, each unit at full size: gdv_mirror_hazard,
gdv_mirror_join (with its four completion rings), gdv_mirror_fork (with the nine macros of the link W buffer) and
gdv_mirror_regs. None of them needed a reduced size. The engine's top level, with its AR and R slices, and its reset
synchronizer are not laid out alone. Three units are laid out at a time (``PNR_JOBS``) on three cores each (``PNR_CORES``). ``PNR_UNITS`` names the units to lay out, so that a
release can lay out again only the units whose RTL changed, and the equivalence check then takes the same units.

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

Settings
~~~~~~~~

``syn/config.mk`` holds the flow settings and uses only the flow's own variables. The layout reads the synthesis
constraints in ``syn/gdv.sdc`` and four scripts hooked into the flow.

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
     - Square core at 40% utilization with a 2 um margin, placement density 0.60. ``gdv_drain``, which has no
       macro, takes 50% utilization and placement density 0.65. Its core, about 48 um on a side, still leaves room
       on the four pin layers for its 798 pins
   * - Pins
     - Every track of M4 and M6 (horizontal edges) and of M5 and M7 (vertical edges)
   * - Hold repair
     - 20 ps margin at clock tree synthesis
   * - ``syn/macro_tracks.tcl``
     - After macro placement, moves each macro along x by less than half a track pitch, so that the centre of its
       signal pins lies midway between two tracks of the layer above
   * - ``syn/untimed_reset.tcl``
     - Turns recovery and removal checks off at the floorplan and at global placement
   * - ``syn/reset_timing.tcl``
     - Turns them on again before clock tree synthesis and gives ``rst_n`` 375 ps maximum and 20 ps minimum input
       delay
   * - ``syn/layout_report.tcl``
     - Writes ``6_signoff.rpt`` after the final report

The macro pins sit on M4 at the macro edge, and the fakeregfile macros carry their own M4 power rails 0.048 um behind
them. Where a track of M5 falls just inside the pin edge, the router drops its via onto the pin and the via's
enclosure comes within spacing of those rails. Before release 1.0, gdv_wr_tracker left between 6 and 365 violations at
such a column before the macros were moved, and 1,295 in a run that placed every pin edge 8 nm past a track on
purpose.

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

The three units whose RTL changed since release 1.2 (gdv_host_ingress, gdv_flush and gdv_outbound) were laid out
on the RTL of commit c98be27 by ``make pnr-unit-<unit>``, gdv_host_ingress and gdv_flush two at a time on three cores
each and gdv_outbound alone on four (``PNR_CORES``, with ``SYNTH_THREADS`` the same). ``make equiv`` then proved the
three routed netlists, and ``make gate`` ran its four checks on the netlists of ``make synth`` of the same commit
(see Equivalence and gate level). Every step passed.

gdv_regs and gdv_drain were laid out on the RTL of commit d9915e8 by one run of ``make pnr``, three at a time on two
cores each, which also proved them and passed in 11 minutes 24 seconds. gdv_wr_tracker and gdv_mem_sched were laid
out on commit 1ccb099, two at a time on two cores each by ``make pnr-unit-<unit>``, and proved by ``make equiv``.
gdv_resp_route has not changed since release 1.0, and its row is that of release 1.0. The RTL of each of these units
is the same on commit c98be27 as on the commit of its row, but for one blank line removed from gdv_drain_log.

The four units of the mirroring engine were laid out on the RTL of commit 8407eef by one run of ``make pnr`` with
``PNR_UNITS`` naming them, two at a time on three cores each (``PNR_JOBS=2``, ``PNR_CORES=3``, ``SYNTH_THREADS=3``).
The run then proved the four routed netlists, two at a time on three threads each, and ran ``make gate`` on the
bridge and the sequencer, whose layouts were not redone. It passed and took 11 minutes 57 seconds in all.

In every unit every net was routed and the detailed router left no violation. The routed cell count leaves out tap
and filler cells and includes the buffers and the clock tree added by the flow. Slack is the worst over all paths at
each corner after extraction.

.. list-table:: Layout by unit
   :header-rows: 1

   * - Unit
     - RTL
     - Cells after synthesis
     - Cells routed
     - Area (um2)
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - Flow (min)
     - Equivalence (s)
   * - gdv_host_ingress
     - c98be27
     - 21,267
     - 30,715
     - 3,749
     - +442.3
     - +74.6
     - +892.8
     - +33.9
     - 1.9
     - 19
   * - gdv_regs
     - d9915e8
     - 72,810
     - 102,146
     - 13,869
     - +214.5
     - +82.8
     - +705.1
     - +37.7
     - 6.0
     - 81
   * - gdv_drain
     - d9915e8
     - 7,399
     - 9,013
     - 1,274
     - +671.5
     - +66.8
     - +920.0
     - +30.8
     - 1.4
     - 12
   * - gdv_wr_tracker
     - 1ccb099
     - 137,231
     - 162,263
     - 23,992
     - +8.5
     - +68.8
     - +651.3
     - +33.7
     - 15.0
     - 129
   * - gdv_flush
     - c98be27
     - 26,001
     - 31,860
     - 4,444
     - +578.8
     - +63.9
     - +898.4
     - +27.9
     - 2.0
     - 18
   * - gdv_mem_sched
     - 1ccb099
     - 33,409
     - 47,378
     - 8,340
     - +356.0
     - +76.3
     - +834.8
     - +14.8
     - 5.2
     - 18
   * - gdv_resp_route
     - 714ac40
     - 168,008
     - 221,811
     - 40,747
     - +307
     - +69
     - +965
     - +19
     - 14.3
     - 82
   * - gdv_outbound
     - c98be27
     - 48,977
     - 76,758
     - 9,200
     - +122.4
     - +70.4
     - +852.1
     - +30.7
     - 3.8
     - 43
   * - gdv_mirror_join
     - 8407eef
     - 92,132
     - 99,022
     - 14,159
     - +127.6
     - +75.2
     - +869.5
     - +34.1
     - 5.6
     - 63
   * - gdv_mirror_hazard
     - 8407eef
     - 60,855
     - 67,748
     - 9,497
     - +404.6
     - +75.0
     - +990.2
     - +34.6
     - 4.5
     - 29
   * - gdv_mirror_fork
     - 8407eef
     - 11,124
     - 19,360
     - 4,527
     - +491.5
     - +62.9
     - +1,038.3
     - +25.1
     - 1.9
     - 6
   * - gdv_mirror_regs
     - 8407eef
     - 667
     - 960
     - 126
     - +605.8
     - +36.9
     - +965.3
     - +22.0
     - 1.0
     - 3

On commit 1ccb099 the worst WC setup path of gdv_wr_tracker runs from the input ``ingress_tracker_seg`` to the
stage-2 segment register (``seg_s2_q``) through 21 logic cells and 29 hold buffers, which take about 1,070 ps at WC.
The buffers were added to meet the BC hold check of the 20 ps minimum input delay against the delay of the clock tree
(about 350 ps at WC). Every input of a unit laid out alone carries this check. At release 1.0 the same unit had +98
ps.

Synthesized alone on commit c98be27 for the layout, gdv_host_ingress misses the clock by 145.3 ps and gdv_outbound by
106.0 ps, on paths from their window configuration inputs (``regs_ingress_win_cfg`` into the stream entry register,
``regs_outbound_win_cfg`` into the lookup's issue register). Those inputs take the 375 ps budget of a block port,
although in the bridge they come straight from registers of the APB management file, where ``make synth`` of the
whole bridge puts the same paths at +165 ps and above. The layout meets these paths at both corners.

Synthesized alone on commit 8407eef, gdv_mirror_join misses the clock by 16.7 ps at its due register (``due_q``, 2
endpoints), on paths from the input ``regs_join_timeout``. That input takes the 375 ps budget of a block port, although
in the engine it comes straight from a register of gdv_mirror_regs. The layout meets these paths, and the worst WC
setup path of the routed unit runs from ``now_q`` to ``due_q`` with +127.6 ps. In gdv_mirror_fork, whose 680 input
bits each carry the BC hold check, hold repair at clock tree synthesis stopped at its buffer limit after 3,413
buffers, and repair after global routing added 1,629 more. Hold is met at both corners after routing, and these
buffers are most of the 8,236 cells that the layout added to the unit.

