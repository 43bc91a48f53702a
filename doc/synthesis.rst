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
whose ASAP7 platform supplies the libraries. A run takes about six minutes and 2 GB on six threads.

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

The figures below are those of one run of ``make synth`` on the RTL of this revision.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Result
     - Value
   * - Worst setup slack, netlist timed with fan-out wire loads and no buffering
     - +36 ps
   * - Total negative slack, same timing
     - 0
   * - Worst setup slack, with layout buffers and clock tree estimated
     - +4 ps
   * - Endpoints with a slack under 190 ps
     - 321
   * - Cells, of which registers
     - 573,412, 125,476
   * - Cell area including macros
     - 99,204 um2

The netlist timing leaves nets of high fan-out unbuffered, because the router repairs them, and so it is pessimistic.
The estimate buffers them and adds a clock tree. Its latest path runs from the ingress stream output
(``u_stream/out_q``) to the held-read counter of the tracker (``u_held_reads/count_ahead_q``). Slack moves by up to
about 100 ps between runs, because synthesis spends spare time on area.

.. list-table:: Area by unit
   :header-rows: 1
   :widths: 40 15 20 25

   * - Unit
     - Instances
     - Cells
     - Area (um2)
   * - gdv_resp_route
     - 1
     - 165,211
     - 35,545
   * - gdv_wr_tracker
     - 1
     - 144,695
     - 22,667
   * - gdv_regs
     - 1
     - 64,413
     - 11,158
   * - gdv_host_ingress
     - 4
     - 67,812
     - 10,699
   * - gdv_mem_sched
     - 1
     - 32,255
     - 6,971
   * - gdv_outbound
     - 1
     - 46,172
     - 6,746
   * - gdv_flush
     - 1
     - 25,438
     - 3,880
   * - top level and reset synchronizer
     - 1
     - 27,416
     - 1,538

Timing margin
~~~~~~~~~~~~~

Because slack moves by up to about 100 ps between runs, a path that meets the clock by less than 10% of the period
(190 ps) after synthesis is treated as failing and fixed in the RTL. The clock is not relaxed, and the constraints
still hold no timing exception. Four passes of RTL fixes took the count of such endpoints from 2,027 to 495. They
register decodes and picks, hold queue heads in registers, keep precomputed sums and payment flags in the deficit
arbiters, form both steps of a counter ahead of a late select, and let queue storage take push data in every cycle.
Taking the host W ready from the host's own registers, in this revision, removed the W buffer arbiter's paths into
the ingress, and the count now stands at 321.

.. list-table:: Endpoints under 190 ps, this revision
   :header-rows: 1
   :widths: 60 20 20

   * - Start and end registers
     - Endpoints
     - Worst slack
   * - Host link state (``host_link_up`` input) into the outbound port's AW register and job queue
     - 121
     - +36 ps
   * - Read order pick (``u_order/picked_q``) into the one-hot pick register
     - 7
     - +49 ps
   * - Window enables (``u_apb/win_en_q``) into the ingress window busy counts
     - 34
     - +94 ps
   * - Response B register (``u_route/b_q``) into the write order links
     - 6
     - +114 ps
   * - Tracker stage 2 host (``host_s2_q``) into the line table counters
     - 97
     - +127 ps
   * - Outbound B queue pointer into the write lookup entry count
     - 1
     - +156 ps
   * - AR queue head of one host into the AR queue heads of the others
     - 55
     - +167 ps

The worst group starts at an input port with the full 375 ps input budget and runs through the outbound port's
link-down handling. Registering ``host_link_up`` at the top level would remove it, but would move the link-down
cycle at every port, which the specification fixes.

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

The units are proved separately, two at a time (``EQUIV_JOBS``), and the list can be changed with ``EQUIV_UNITS``.
A proof of the whole block as one unit (557,038 cells) ended after 34 minutes without an answer, because no partner
was found for the registers of the reset synchronizer and 4,780 others.

Synthesis for the check keeps every register in the polarity of the RTL and writes the design at its inner stages,
which guide the search (``SYNTH_SAME_POLARITY=1`` and ``SYNTH_STAGES``). Without other input, ``make equiv``
synthesizes each unit in this way and proves the result. The layout passes its routed netlists in ``PNR_NETLISTS``, a
list of unit=path pairs, and the stages of the synthesis behind each one in ``PNR_STAGES``, a list of unit=folder
pairs. Netlist and reference are made from one copy of ``rtl/``, taken when the check of a unit starts, because the
sources may change during a long run. Each unit leaves one line in ``build/equiv/results/``.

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

Each check was seen to fail when it should. A netlist of gdv_flush with one AND2 cell changed to an OR2 was reported
as different, and the reset testbench run on the RTL without asserting ``rst_n`` reported 12 of the 22 control ports
as unknown.

Layout
------

The synthesized netlist is placed and routed by the router under the stock OpenROAD flow scripts, on the ASAP7
platform, with the flow's own synthesis skipped. ``make pnr`` synthesizes each layout top with every register in
the polarity of the RTL, runs the flow to GDS in one call per unit, prints the sign-off figures of each run and fails
if any of them misses. It then runs ``make equiv`` and ``make gate`` on the routed netlists. It runs outside CI, and
``FLOW_HOME`` must name the flow scripts.

The block is laid out unit by unit, because it holds over half a million cells. A run of the whole block on four cores was stopped after 41 minutes in clock tree synthesis,
with placement alone having taken 25 minutes. Each of the seven units (gdv_host_ingress, gdv_wr_tracker, gdv_flush,
gdv_mem_sched, gdv_resp_route, gdv_outbound and gdv_regs) is synthesized at full size as its own top and laid out
from the same settings and constraints, so its ports take the budgets of the block's ports. The four host ingress
instances are the same module, and one is laid out. The top-level glue and the reset synchronizer are not laid out
alone. Three units are laid out at a time (``PNR_JOBS``) on three cores each (``PNR_CORES``).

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
     - Square core at 40% utilization with a 2 um margin, placement density 0.60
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
enclosure comes within spacing of those rails. gdv_wr_tracker left between 6 and 365 violations at such a column
before the macros were moved, and 1,295 in a run that placed every pin edge 8 nm past a track on purpose.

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

One call of ``make pnr`` on the RTL of this revision took 21 minutes on eight cores and passed. Every unit was
synthesized and laid out with the settings above. In every unit every net was routed and the detailed router left no
violation. The routed cell count leaves out tap and filler cells and includes the buffers and the clock tree added by
the flow. Slack is the worst over all paths at each corner after extraction. Each routed netlist was proved equal to
the RTL of its unit.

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
     - Flow (min)
     - Equivalence (s)
   * - gdv_host_ingress
     - 21,293
     - 29,518
     - 3,637
     - +480
     - +75
     - +926
     - +29
     - 1.7
     - 8
   * - gdv_wr_tracker
     - 137,055
     - 153,972
     - 23,333
     - +98
     - +52
     - +654
     - +34
     - 10.4
     - 64
   * - gdv_flush
     - 25,432
     - 30,755
     - 4,310
     - +711
     - +67
     - +936
     - +26
     - 1.6
     - 9
   * - gdv_mem_sched
     - 33,407
     - 54,243
     - 8,978
     - +106
     - +46
     - +747
     - +34
     - 3.8
     - 13
   * - gdv_resp_route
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
     - 48,780
     - 78,898
     - 9,339
     - +215
     - +75
     - +821
     - +26
     - 5.1
     - 14
   * - gdv_regs
     - 72,763
     - 104,597
     - 14,109
     - +163
     - +80
     - +696
     - +35
     - 7.8
     - 74

``make gate``, run by the same call on a fresh synthesis of the whole block, passed both checks: the reset from
unknown values (14 s) and ``flush_record`` (1 s, after the build).
