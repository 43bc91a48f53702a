# Glendive-NTB

Glendive-NTB is a four-host non-transparent bridge between PCIe host ports and a storage-class memory fabric. Each
host reaches the appliance memory through 16 translation windows, and the flush-completion protocol tells it exactly
when its posted writes are power-fail protected. Firmware programs the bridge over APB and reaches host memory through
8 outbound windows per host. One clock runs every port at 533 MHz.

Beside the bridge sits its first companion block, the power-loss drain sequencer `gdv_drain`. When the power supply
warns that input power is failing, or firmware asks for a planned shutdown, it closes the host ports, waits until
every accepted host write is protected, writes a 128-byte drain log into the fabric and tells the power controller
that the appliance may lose power.

The second companion block, the synchronous mirroring engine `gdv_mirror`, sits between the bridge's memory port and
the fabric. It copies every persistent write to a partner appliance over a mirror link and answers the bridge only
once both copies are protected, so a successful flush record means that the data is durable in both appliances.

```
            host 0..3 AXI slave (256b)                         host 0..3 AXI master (256b)
                   |                                                    ^
          +--------v---------+   W rows   +---------------+             |
          | gdv_host_ingress |----------->| gdv_mem_sched |--AW/W/AR--> memory AXI master (512b)
          |  (one per host)  |            |  W buffer,DRR |
          +--------+---------+            +-------^-------+
                   | ordered stream               | AW/AR segments
          +--------v---------+                    |
          |  gdv_wr_tracker  |--------------------+
          |  ordering point  |<----- B ------+
          +--+-----+-----+---+               |
     flushes |     | reg ops         +-------+--------+
    +--------v-+ +-v--------+        | gdv_resp_route |<--- B/R --- memory
    | gdv_flush| | gdv_regs |<-APB   | read buffer,   |---> host R
    +----+-----+ +----+-----+        | read reorder   |
         | records    | MSI-X        +----------------+
    +----v------------v-----+
    |     gdv_outbound      |<--- firmware AXI slave (256b)
    +-----------------------+---> host AXI masters

  memory AXI master --> +------------+ --- AW/W/AR, B/R ---> fabric
    of gdv_top          | gdv_mirror | --- AW/W, B --------> mirror link (64-bit address)
                        +------------+ <--- APB (engine registers), mirror_link_up

  pwr_fail_n --> +-----------+ <--- APB (sequencer registers)
                 | gdv_drain |--- quiesce req/ack, status ---> gdv_top
                 +-----+-----+---> done, ok, irq
                       |
                       +---> log AXI master (512b) ---> fabric
```

## Features

Each feature below is exercised by the tests named in doc/test_plan.rst.

- Four host ports, each an AXI4 slave (256-bit data, 64-bit address, BAR number in AxUSER) and an AXI4 master for
  records, MSI-X and firmware traffic.
- 16 power-of-two translation windows per host with a two-stage masked-compare lookup (lowest index wins),
  bit-replacement translation to 52 bits, read, write and persistent permissions, and per-window in-flight counts
  (WIN_BUSY) for draining before reprogramming.
- Faults (window miss, permission, unsupported burst, register misuse) answered with SLVERR on every beat, recorded in
  a 16-entry fault queue per host, with a sticky overflow bit and counters.
- One ordering point for the four hosts: 256 write trackers (16 reserved, at most 128 per host), 128 read trackers
  (8 reserved, at most 64 per host), a hashed line table that holds a read behind the same host's earlier overlapping
  writes without blocking its later writes, and four open epochs per persistence group.
- The flush-completion protocol: FLUSH_REQ with a 16-byte record written to GRP_RECORD and the group's MSI-X message,
  coalescing over GRP_COALESCE cycles, blocking FLUSH_SYNC reads, per-epoch error bits and a sticky GRP_ERR whose
  clear is ordered with the group's flushes.
- Byte-weighted deficit round robin among hosts on memory AW/W and AR, with the W buffer's write port arbitrated by
  the same weights, and one AXI ID per host so that each host's writes stay in order.
- Doorbells with set/clear pairs and masks, 16 shared scratchpads, peer-visible register writes held until the
  writer's earlier memory writes have retired, and an MSI-X table with PBA per host.
- 8 outbound windows per host for firmware, with per-ID ordering and hardware disable of a window on a host error.
- Link-down of one host and global reset in mid-traffic, with stale operations completed silently.
- The power-loss drain sequencer: a filtered power-fail warning or a firmware START closes every host's AW and AR in
  one cycle (the drain point), the bridge acknowledges once every write accepted before it has its memory B and every
  pending flush has completed, and a two-beat persistent log records each group's sequences, last status and pending
  errors and each host's outstanding work. DRAIN_LIMIT and LOG_LIMIT bound the waits, RELEASE reopens the hosts, and
  DRAIN_LOG_ID ties a log to its boot.
- The synchronous mirroring engine: persistent writes copied to the partner while the state is SYNC, an exact
  256-entry overlap check that holds a mirrored write behind another host's outstanding write to the same 256-byte
  block, per-host completion rings that answer the bridge only after the fabric's and the partner's B, a break on a
  link error, a link-down or MIRROR_TIMEOUT that fails the waiting writes with SLVERR and counts the link Bs they
  still owe, a timeout in every state, and SYNC entered only with the link up and no link burst outstanding.

## Running

```
make lint elab test coverage formal mutants
```

This is the command that CI runs. `make lint` runs Verilator with `-Wall` and slang on the bridge, the drain
sequencer and the mirroring engine, each at full size and at the reduced size used by the proofs, and checks that `rtl/` is formatted as
Verible formats it. `make elab` reads the three tops with the synthesis tool and refuses latches,
combinational loops and undriven or multiply driven nets. The top-level tests run on a testbench top that joins the
bridge, the sequencer, the engine, the fabric model and a link controller model with its partner image. Every test
of the bridge and the sequencer runs with the engine present and mirroring off.
`make test` runs the unit testbenches, the reference model's self-test and the top-level suite, and ends with a line
`N passed, N failed`. `make coverage` measures line and branch coverage of `rtl/` with Verilator over the same tests
and checks the test plan's cover points and the checkers' cover properties. `make formal` runs the proofs and their
concurrent twins in simulation, and `make mutants` runs the 52 deliberate test bugs of the mutant table.

Outside CI, `make synth` synthesizes the bridge, the drain sequencer and the engine at full size for ASAP7,
`make pnr` lays out the seven bridge units, the whole sequencer and the engine's four units one by one (`PNR_UNITS`
names a subset) and then runs `make equiv` (equivalence of each unit's routed netlist with its RTL) and `make gate`
(the synthesized bridge, sequencer and engine at gate level), `make model` runs the protocol models and
`make mutant-equiv` the equivalence proofs of four mutant rows. The tools that run each step, and their versions, are
listed in tools/README.rst.

## Documents

- doc/interface.rst: ports, registers and behaviour of the bridge, the reference for verification.
- doc/drain.rst: ports, registers, sequence and log of the drain sequencer.
- doc/mirror.rst: treatment of writes, overlap check, completion, states, break and registers of the mirroring
  engine.
- doc/design_review.rst: the cases found in the plan and the tests that cover them.
- doc/test_plan.rst: features, tests, cover points and coverage.
- doc/synthesis.rst: synthesis, timing margin, layout, equivalence and gate level.
- doc/known_issues.rst: missed targets, checks outside CI and weaknesses.

## Results

Each figure was measured on the RTL of this revision by the make target named beside it, except where the row names
an earlier commit whose RTL of that unit is the same. doc/synthesis.rst gives the synthesis, layout, equivalence and
gate-level runs in full.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Memory W utilization, four hosts writing back-to-back 256-byte bursts, B after 300-800 ns | at least 92% over 200,000 cycles | 100.00% | `make test` (perf_throughput) |
| Write byte shares at weights 1:1:1:1 | within 2 points | 25.00% each | `make test` (perf_fairness_equal) |
| Write byte shares at weights 4:2:1:1 | within 2 points | 50.00, 25.00, 12.50, 12.50% | `make test` (perf_fairness_weighted) |
| Throughput of hosts 1-3 with host 0's B held 50 us | lose at most 5% | gain 31.2% each | `make test` (perf_isolation) |
| Record AW after the last covered B at the bridge's memory port, outbound idle | at most 20 cycles | 6 cycles (9 after the fabric's B) | `make test` (perf_flush_latency) |
| FLUSH_SYNC R after the last covered B at the bridge's memory port | at most 12 cycles | 9 cycles (12 after the fabric's B) | `make test` (perf_flush_latency) |
| Memory R utilization, four hosts reading 256-byte bursts | no target | 99.90% | `make test` (perf_reads) |
| Memory R utilization, two hosts reading 256-byte bursts | no target | 94.87% | `make test` (perf_reads_two) |
| Host R beats per cycle, 32-byte reads back to back | no target | 1.000 for one host on four IDs, 0.250 each for four hosts, 0.333 for one host on one ID | `make test` (perf_small_reads) |
| Reads held by the line table, at 20.6% memory W load | no target | 10.51% (413 of 3,930 reads) | `make test` (perf_read_held) |
| Memory W utilization, 256-byte writes at offset 0xC0 | no target | 94.12% | `make test` (perf_unaligned) |
| Drain under full four-host write load, B after 300-800 ns: cycles from trigger to acknowledge and to done | no target | 479 and 725 cycles | `make test` (drain_load) |
| Drain of an idle bridge: cycles from trigger to acknowledge and to done | no target | 4 and 250 cycles | `make test` (drain_idle) |
| Memory W utilization with mirroring on, four hosts on disjoint blocks, fabric and partner B after 300-800 ns | at least 92% over 200,000 cycles | 100.00%, link W 100.00%, MIRROR_HELD 0 | `make test` (perf_mirror_throughput) |
| Throughput of hosts 1-3 with mirroring on and host 0's link B held 50 us | lose at most 5% | gain 31.2% each | `make test` (perf_mirror_isolation) |
| Lines and branches of `rtl/`, the drain sequencer and the engine included | at least 90% each | 99.5% of lines, 99.0% of branches (the engine 100% of both), all 106 cover points and 144 cover properties reached, no waiver | `make coverage` |
| Mutant rows killed or proved equivalent | every row | 48 killed, 4 proved equivalent, none waived (12 rows in the engine) | `make mutants`, `make mutant-equiv` |
| Proofs at 2 hosts, 2 groups, 8 trackers (the engine at 2 IDs, 8 table entries, 4 ring slots) | pass | bridge: 7 unbounded, 1 bounded (depth 8), the quiesce among them; drain sequencer: 2 unbounded; engine: 4 unbounded (B order, OKAY rule, owed count, overlap, answer bound); all pass | `make formal` |
| Protocol models | no error, no deadlock | the flush model passes with the clear mark, 12.2 million states; the ordering-point model passes (release 1.0); the quiesce model passes, 7.7 million states; the mirroring completion model passes, 7.5 million states, and the overlap model, 230,000 states | `make model` |
| Worst setup slack at 1,876 ps, ASAP7 slow corner, after synthesis | no negative slack, 190 ps aimed for | bridge: +15.7 ps (+25 ps by the layout estimate), 557 endpoints under 190 ps; sequencer: +143 ps, 2 under 190 ps; engine: +70.5 ps, 4 under 190 ps | `make synth` |
| Cells and area including RAM macros | none | bridge: 572,232 cells, 99,151 um2; sequencer: 7,308 cells, 1,135 um2; engine: 166,209 cells, 26,506 um2 | `make synth` |
| Layout at WC and BC, the bridge and the engine unit by unit and the sequencer whole | every net routed, no router violation, no negative slack | all 12 pass (worst WC setup +8.5 ps, worst BC hold +14.8 ps; engine units at least +127.6 ps and +22.0 ps); host_ingress, flush and outbound laid out on this revision, regs at d9915e8, wr_tracker and mem_sched at 1ccb099, resp_route at release 1.0, the engine at 8407eef, with the same RTL | `make pnr` |
| Routed netlist equal to the RTL | proved | all 12 proved, the three units laid out on this revision among them | `make pnr` (`make equiv`) |
| Synthesized bridge, sequencer and engine at gate level | flush_record, drain_load and mirror_smoke pass, control outputs known after reset | all four pass | `make pnr` (`make gate`) |

This revision is release 1.2 with four mends of the bridge: work accepted before a link-down but still in its
window lookup, window enables while a request waits before its lookup, firmware accesses to a host that were not
issued when its link fell, and a GRP_ERR clear that waits in the host's stream while an error arrives. The CI targets
were run on this revision on a clean clone with an empty home folder. `make synth`, the layout of the three units whose
RTL changed (with `make equiv`), `make gate`, the flush protocol model and the equivalence proofs of mutant rows 02 and 30 were run on its RTL, the model with the
Makefile's commands on three threads. The other layouts, protocol models and mutant equivalence proofs were run for
earlier revisions, and the RTL, lines and rules they check have not changed since. doc/known_issues.rst lists the
synthesis margin that misses its aim, the media scrub-and-repair engine, which is not yet built, and the weaknesses
that remain.
