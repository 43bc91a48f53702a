# Glendive-NTB

Glendive-NTB is a four-host non-transparent bridge between PCIe host ports and a storage-class memory fabric. Each
host reaches the appliance memory through 16 translation windows, and the flush-completion protocol tells it exactly
when its posted writes are power-fail protected. Firmware programs the bridge over APB and reaches host memory through
8 outbound windows per host. One clock runs every port at 533 MHz.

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
```

## Features

The list below is kept to what the tests show working.

## Running

```
make lint elab test
```

`make lint` runs Verilator with `-Wall` and slang on the full-size build and on the reduced build used by the proofs,
`make elab` reads the whole design with the synthesis tool and refuses latches, combinational loops and undriven or
multiply driven nets, and `make test` runs the unit testbenches and the top-level suite and ends with a line
`N passed, N failed`. `make model` runs the protocol models (outside CI). The tools that run each step, and their
versions, are listed in tools/README.rst.

## Documents

- doc/interface.rst: ports, registers and behaviour, the reference for verification.
- doc/design_review.rst: the cases found in the plan and the tests that cover them.
- doc/test_plan.rst: features, tests and cover points.
- doc/known_issues.rst: failing tests, missed targets and features not yet built.

## Results
