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
