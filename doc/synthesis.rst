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
     - 1R1W, 256 x tracker state
     - 2 ``fakeregfile_128x64`` in depth
     - Row chosen by the top address bit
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

The figures below come from one run on the RTL as it stood while several units were still being written. Rerun
``make synth`` for the current state.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Result
     - Value
   * - Worst setup slack, netlist timed with fan-out wire loads and no buffering
     - -196 ps
   * - Total negative slack, same timing
     - -170,804 ps over 3,713 endpoints
   * - Worst setup slack, with layout buffers and clock tree estimated
     - +1 ps
   * - Cells, of which registers
     - 542,756, 118,572
   * - Cell area including macros
     - 94,399 um2

The netlist timing leaves nets of high fan-out unbuffered, because the router repairs them, and so it is pessimistic.
The estimate buffers them and adds a clock tree. Both timings find the same paths at the top, and the estimate leaves
no margin for placement, so every path below is to be fixed in the RTL.

Worst paths
~~~~~~~~~~~

The ten worst endpoints all lie on the first row. The table gives the worst path of each failing pair of register
groups, with host and bit indices dropped, for the ten worst pairs. Levels count the cells between the launching and
the capturing register.

.. list-table::
   :header-rows: 1
   :widths: 38 38 12 12

   * - Start
     - End
     - Slack (ps)
     - Levels
   * - ``u_route/g_host.u_return/queue_rd_ptr_q``
     - ``u_route/u_buffer/buffer_return_rd_resp``
     - -196
     - 27
   * - ``u_route/g_host.u_order/free_ptr_q``
     - ``u_route/g_host.u_return/cur_q``
     - -162
     - 28
   * - ``u_route/g_host.u_order/free_ptr_q``
     - ``u_route/g_host.u_return/cur_zero_left_q``
     - -154
     - 25
   * - ``u_route/g_host.u_order/free_ptr_q``
     - ``u_route/g_host.u_return/cur_arrived_q``
     - -120
     - 24
   * - ``u_route/g_host.u_order/free_ptr_q``
     - ``u_route/g_host.u_return/cur_dispose_q``
     - -109
     - 27
   * - ``apb_paddr``
     - ``u_regs/u_apb/win_q``
     - -106
     - 23
   * - ``u_sched/g_host.u_aw_queue/rd_ptr_q``
     - ``u_sched/u_wbuf/ring_unread_q``
     - -99
     - 33
   * - ``u_tracker/s2_seg_q``
     - ``u_tracker/s2_seg_q``
     - -92
     - 38
   * - ``u_sched/g_host.u_aw_queue/rd_ptr_q``
     - ``u_sched/u_wbuf/ring_alloc_ptr_q``
     - -86
     - 31
   * - ``apb_paddr``
     - ``u_regs/u_apb/out_q``
     - -81
     - 23

Thirteen more pairs fail by 4 to 63 ps. They are listed, with the unit they belong to, in the next section.

Area by unit
~~~~~~~~~~~~

Cells that optimization shares between units are counted at the top level.

.. list-table::
   :header-rows: 1
   :widths: 40 15 20 25

   * - Unit
     - Instances
     - Cells
     - Area (um2)
   * - gdv_resp_route
     - 1
     - 162,514
     - 35,102
   * - gdv_wr_tracker
     - 1
     - 140,005
     - 21,722
   * - gdv_regs
     - 1
     - 59,413
     - 10,362
   * - gdv_host_ingress
     - 4
     - 60,380
     - 9,447
   * - gdv_outbound
     - 1
     - 45,168
     - 6,595
   * - gdv_mem_sched
     - 1
     - 28,050
     - 6,258
   * - gdv_flush
     - 1
     - 21,310
     - 3,355
   * - gdv_reset_sync
     - 1
     - 3
     - 1
   * - Top level
     - 1
     - 25,913
     - 1,559
   * - Total
     -
     - 542,756
     - 94,399

Failing paths and fixes
-----------------------

Every failing pair of register groups is listed under its cause, with the worst slack of the group. The clock stays at
1,876 ps and each path is to be fixed in the RTL. Line numbers refer to the RTL of the run above.

.. list-table::
   :header-rows: 1
   :widths: 28 32 40

   * - Paths
     - Cause
     - Fix
   * - Read return pick (-162 ps, 28 levels): ``u_order/free_ptr_q`` to ``cur_q``, ``cur_zero_left_q``,
       ``cur_arrived_q`` and ``cur_dispose_q`` (``gdv_rd_order.sv`` lines 136-168, ``gdv_rd_return.sv`` lines
       194-236)
     - 64 compares against the free pointer, two 64-bit lowest-set searches, an encode to a slot number and a
       64-way multiplexer of every slot field, all in the cycle that loads ``cur_q``
     - Register the pick. ``cur_valid_q`` already blocks a pick for at least one cycle after each one, so the one-hot
       pick can be held in a register and the fields taken from it by an AND-OR select. Keep the slots at or above
       the free pointer as a mask register that moves with the pointer, in place of the compares. The registered
       pick adds a cycle to a return that finds the sequencer idle, which the FLUSH_SYNC budget of 12 cycles must
       absorb.
   * - Read buffer status (-196 ps, 27 levels): ``u_return/queue_rd_ptr_q`` to ``u_buffer/buffer_return_rd_resp``
       (``gdv_rd_buffer.sv`` lines 26-35)
     - The row request, the bank arbiter and the row select precede a 256-way read of the flop array of row status
     - Register the granted row with the macro read and select the status from the registered row in the next
       cycle, alongside the macro data.
   * - Ordering point admission (-92 ps, 38 levels): ``s2_seg_q`` to ``s2_seg_q``, ``s2_line_index_q`` and the
       ingress ``u_stream/out_q`` (``gdv_wr_tracker.sv`` lines 120-184, ``gdv_trk_pool.sv`` lines 97-115,
       ``gdv_held_reads.sv`` line 34)
     - Stage-1 eligibility takes the stage-2 forwarding into the reserve and cap test, which adds to each host
       count, sums four reservations and compares. The held-read release compare joins it, and the stream arbiter,
       the host encode and the host multiplexers follow before the stage-2 registers and the ingress ready.
     - Keep the total reservation in a register updated by increment and decrement, and compute ``can_alloc`` for
       both outcomes of the stage-2 allocation so that it selects late. Release held reads from ``reached_q``
       alone, one cycle later. Register ``host_link_up`` for all hosts and select it with ``s2_host_q`` in stage 2.
   * - Tracker free list (-51 ps, 26 levels): ``u_wr_order/head_q`` to ``u_wr_pool/list_q`` (``gdv_wr_order.sv``
       line 57, ``gdv_trk_pool.sv`` lines 30-58)
     - The retire test reads ``mark_q`` through a 256-way multiplexer at the head, and the four frees then take
       push positions by a running count and are compared with all 256 list entries
     - Hold the mark of each head in a register that moves with the head. Register the frees for one cycle before
       they enter the list, because a freed tracker is not needed in the cycle it retires.
   * - AW issue (-99 ps, 33 levels): ``u_aw_queue/rd_ptr_q`` to ``ring_unread_q``, ``ring_alloc_ptr_q`` and the
       burst ``count_q`` and ``rd_ptr_q`` of the W buffer (``gdv_mem_sched.sv`` lines 116-203, ``gdv_fifo.sv``
       line 60)
     - The queue head multiplexer, the cost adder, two deficit compares, the round-robin arbiter and the issue select
       all precede the ring pointer arithmetic in the W buffer
     - Hold each AW queue head, with its cost, in a register. Register the issue to the W buffer, because the ring
       counters are needed only by the next W read.
   * - W buffer read address (-63 ps, 6 levels): ``u_wq/rd_ptr_q`` to the macro ``raddr_in`` (``gdv_wbuf.sv`` line
       258)
     - The queue head is read through a multiplexer and added to the row count, and the sum drives nine macro
       address pins
     - Register the read address, computing the next one a cycle ahead from the queue head and row count, so that
       the macros are driven from flops.
   * - Scheduler weights (-55 ps, 29 levels): ``u_apb/weight_q`` to ``u_sched/mem_ar_q`` and the AR deficits
       (``gdv_drr.sv`` lines 32-40, ``gdv_wbuf_arb.sv`` lines 25-30)
     - The quantum and the refill limit are derived from the weight on every cycle, in front of the deficit compares
       and the arbiter
     - Register the quantum and the refill limit of each host. They change only on a register write.
   * - APB writes (-106 ps, 23 levels): ``apb_paddr`` to ``win_q``, ``out_q`` and ``out_miss_addr_q``
       (``gdv_regs_apb.sv`` lines 117-204 and 282-350)
     - The address is decoded in the access phase, after the 375 ps input budget, and the lock test and the write
       enables of every window register follow
     - Decode the address in the setup phase, when ``apb_psel`` is asserted without ``apb_penable``, into
       registered area, host, window and lock flags, and build the write enables from them.
   * - Outbound lookup (-51 ps, 30 levels): ``u_apb/out_q`` to ``issue_q`` of both lookups (``gdv_regs_apb.sv``
       line 385, ``gdv_outbound_lookup.sv`` lines 67-114)
     - The window mask is decoded from the size on every lookup, then 32 masked compares, a lowest-set search and
       the translation select share one cycle
     - Store the decoded mask when the size is written. Split the lookup into compare and select stages, as the
       inbound lookup does.
   * - Event counters (-28 ps, 25 levels): ``host_link_up`` to ``fault_cnt_q`` and the host queue pointer to
       ``fault_drop_cnt_q`` (``gdv_regs_apb.sv`` lines 420-437)
     - The fault push and drop events arrive late from the ingress and drive 32-bit saturating increments in the
       same cycle
     - Register the events before the counters. A count that lands one cycle later cannot be told apart by an APB
       read.
