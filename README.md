# Hula-NVMe

Hula-NVMe is an NVMe 2.x host-interface controller for a PCIe Gen5 x4 datacenter SSD, written in SystemVerilog. It sits between the transaction layer of the PCIe endpoint and the flash translation layer (FTL) and handles registers and doorbells, queue management, command fetch and arbitration, PRP and SGL data movement, completions and MSI-X. Firmware is not on the command path. Admin queue management runs in hardware, and admin commands that the hardware does not run go to a firmware mailbox.

```
            BAR0 (AXI4 sub, 64b)                    host memory (AXI4 mgr, 256b)
                   |                                          ^
   +---------------v------------------------------------------|-----------------+
   | hn_regs ---doorbells---> hn_qctx <--claims-- hn_fetch ---+--- hn_mport ---+ |
   |   |  CC/AQA/ASQ/ACQ       SQ pipe   \          ^    |          ^   ^   ^  | |
   |   v                       CQ pipe    hn_arb ---+    | tags     |   |   |  | |
   | hn_rst (enable, reset,      ^   ^                   v          |   |   |  | |
   |   shutdown, fatal)          |   |               hn_trk --xfer--> hn_prp |  | |
   |                             |   +-- hn_qm <----admin---+   ^     |  desc |  | |
   | hn_intr <--irq-- hn_cpl <---+---- completions ---------+   |     v      |  | |
   |   |  MSI-X table, PBA   entry writes ------------------------> hn_dma --+  | |
   |   v                                                         |   hn_buf     | |
   | msix_*                         hn_cmb (enterprise)  hn_beif -+--- be_buf    | |
   +------------------------------------------------------|----------------------+
                                   be_cmd  be_rsp  be_done  be_ctl  fw_apb
```

## Features

| Feature | Boot build | Enterprise build |
|---|---|---|
| I/O queue pairs | 32 | 512 |
| Commands in flight | 512 | 2,048 |
| MSI-X vectors | 33 | 513 |
| CAP.CQR | 1 | 0, queues may be PRP lists |
| Data pointers | PRP | PRP and SGL |
| Arbitration | round robin | round robin, weighted round robin with urgent class |
| SQ associations (NVM Sets) | no | up to 32 sets |
| Controller memory buffer | none | 32 KiB, SQs and CQs |

Both builds take queues of 2 to 65,536 entries, memory pages of 4 KiB to 64 KiB, 64- or 128-byte SQ entries and 16- or 32-byte CQ entries. One 533 MHz clock runs the whole block. The enterprise build is selected by the define `HN_ENTERPRISE` (`rtl/hn_enterprise.f`), the boot build by `rtl/hn_boot.f`.

The ports, registers, admin commands, statuses and reset behaviour are specified in `doc/interface.rst`. The register header for software is `sw/hn_regs.h`. The review of the architecture is kept in `doc/design_review.rst`, the queue protocol model check in `doc/model.rst` and the test plan in `doc/verification.rst`.

## Building and testing

```
make lint    # Verilator -Wall and slang on both builds
make elab    # structural check of both builds: no latch, loop, undriven or multiply driven net
make test    # unit and top-level tests, both builds
make model   # model check of the queue protocol (outside CI, needs the rumur package)
```

The test command that CI runs is `.ci/run`, which runs `make lint`, `make elab` and `make test` and ends with a line `N passed, N failed`. The commands of the simulator, synthesis and layout tools are kept in `tools/` (see `tools/README.rst`).

## Measured results

No figure has been measured yet. The targets are the requirements' figures:

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Idle tail doorbell to first fetch AR | 20 cycles | not measured | `make test` |
| Idle FTL COMPLETE to CQ entry AW | 24 cycles | not measured | `make test` |
| 4 KiB random reads, 64 queues at depth 64, 533-cycle reads | 170 cycles per command | not measured | `make test` |
| 128 KiB sequential writes from PRP lists | 90% host read port use | not measured | `make test` |
| Weighted round robin shares | within 3% | not measured | `make test` |

## Known issues

- Synthesis, layout, coverage, formal proofs and mutants are not in the Makefile yet.
