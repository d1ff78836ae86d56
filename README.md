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

## Release

The last release is 1.0. End-to-end data protection has been added to the enterprise build since, with its specification, RTL and tests (see the CI run time for what CI gave on it). The checks of a release (`make release`, `make synth` and `make pnr`) have not been run on the present RTL, so the synthesis, layout and coverage figures below are those of release 1.0, and the known issues say what is open. On the RTL, tests and scripts of release 1.0 `.ci/run` passed (315 passed, 0 failed), and so did `make test-release`, `make formal-release`, `make coverage` and `make synth`, and every step of `make pnr` for the boot build and the enterprise build at 64 queue pairs: both layouts meet the pass criteria with a GDS, and their routed netlists are proved equal to the RTL. No data corruption is known, and no hang other than the waits on a host or an FTL that stops answering. The enterprise build at 512 queue pairs is not laid out, and `make synth` misses 533 MHz before layout (see the known issues).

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
| End-to-end data protection | none | 32 namespace formats, LBA data of 512 B to 4 KiB, metadata of 8 to 128 bytes interleaved or separate, PI types 1 to 3 with the 16b Guard, checked and inserted in hardware |

Both builds take queues of 2 to 65,536 entries, memory pages of 4 KiB to 64 KiB, 64- or 128-byte SQ entries and 16- or 32-byte CQ entries. One 533 MHz clock runs the whole block. The enterprise build is selected by the define `HN_ENTERPRISE` (`rtl/hn_enterprise.f`), the boot build by `rtl/hn_boot.f`.

In the enterprise build firmware writes the format of each namespace over APB, the block resolves it for every Read, Write and Compare, converts the FTL's DATA requests to host bytes, moves interleaved or separate metadata, and checks or inserts the guard, application tag and reference tag of every block on the data buffer (`hn_pi`, two lanes of one buffer line a cycle). The ports, registers, admin commands, statuses and reset behaviour are specified in `doc/interface.rst`. The register header for software is `sw/hn_regs.h`. The review of the architecture is kept in `doc/design_review.rst`, the queue protocol model check in `doc/model.rst`, the test plan in `doc/verification.rst` and the proofs in `doc/formal.rst`.

## Building and testing

```
make lint           # Verilator -Wall and slang on both builds, with flop arrays and with memory macros
make elab           # structural check of both builds in both RAM configurations: no latch, loop, undriven or multiply driven net
make test           # unit tests, top-level tests of both builds and the proof properties in simulation (dv/tests.list)
make test-release   # the tests that run before each release only (dv/release_tests.list)
make coverage       # both lists in Verilator: line and branch coverage of rtl/ per unit, and the covergroup bins
make mutants        # one-line RTL faults from dv/mutants/table.tsv, each run against its test, and the proofs of listed equivalent ones
make formal         # the proofs marked ci in formal/run.sh, and the proof harnesses in simulation
make formal-release # every proof of formal/run.sh: the CQ pipe, the tracker and the completion engine at 4 queues and 8 tags, and two mutants
make release        # test-release, formal-release and coverage, each run even when one before it fails
make model          # model check of the queue protocol (needs the rumur package)
make synth          # synthesis and timing on the memory macros of the boot build and of the enterprise build at 64 and 512 queue pairs
make pnr            # layout, equivalence and gate-level runs of the boot build and the enterprise build at 64 queue pairs
```

A test list row is `name file-list top seed status [plusargs]`. A row of `formal/run.sh` is `file task folder limit set`, where the set is `ci` (both proof targets) or `release` (`make formal-release` only), and any other set fails. The commands of the simulator, synthesis, layout and equivalence tools are kept in `tools/`, and `tools/README.rst` gives their versions and the tool that runs each step.

## Memories

Every RAM sits behind `hn_ram_1p` (one port) or `hn_ram_1r1w` (one read and one write port). Both return read data in the cycle after the read and hold it until the next read, write in lanes, and return the old word on a read in the cycle of its write. By default every array is built in flops. With the define `HN_RAM_MACROS` (`rtl/common/hn_ram_macros.f`), an array of over 4,096 bits is built from ASAP7 memory macros where they take less area than flops. Synthesis, layout and the `_macro` test rows use the macros, and `make lint` and `make elab` check both configurations.

Each wrapper picks its macros from its own parameters (`hn_ram_pkg::ram_plan`), and no instance names a macro. It takes the arrangement of least area, counting each macro with its 2 um halo and each flop bit at 0.55 um2. One-port wrappers use the fakeram7 macros, and two-port wrappers use fakeregfile_64x64 and fakeregfile_32x46, stacked for depth. An array deeper than 512 words is never built whole in flops (`FlopMaxWords`), because its write enables and read mux take about four cells a bit. fakeregfile_128x64 is not used, because most of its M4 signal pins lie closer to its own M4 power straps than M4 spacing allows (0.072 um), and the router leaves violations there. Two fakeregfile_64x64 stacked in its place take 468.2 um2 against its 280.9 um2 (791.0 against 464.7 um2 with halos), 67% more macro area for every 128 words of 64 bits (areas from the platform's LEF views).

- Each write lane has macro columns of its own, because the fakeram7 macros have no write mask. The bit mask of the register files is tied high, because synthesis builds no buffer trees to macro pins.
- A two-port array writes its macros one cycle late from a pending-write register and forwards it to a read of the same address, because a register file word read at the edge that writes it is undefined. Every array holds the word read in a register, because a macro output after a cycle without a read is undefined.
- In simulation the flop array runs beside the macro models (`dv/macros`), and `macros_match_flops_a` checks that both give the same word in every lane written since reset.

The count of each macro, from the netlists of `make synth`:

| Macro | Boot | Enterprise, 64 queue pairs | Enterprise, 512 queue pairs |
|---|---|---|---|
| fakeram7_256x32 | 64 | 96 | 96 |
| fakeram7_128x64 | 0 | 0 | 8 |
| fakeram7_64x28 | 5 | 5 | 0 |
| fakeregfile_64x64 | 116 | 459 | 589 |
| fakeregfile_32x46 | 0 | 6 | 6 |
| Total | 185 | 566 | 699 |
| Macro area, without halos | 50,064 um2 | 142,202 um2 | 175,083 um2 |

## Measured results

The targets are the requirements' figures.

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Idle tail doorbell to first fetch AR | 20 cycles | 15 cycles, both builds | `make test` (`top_latency_*`) |
| Idle FTL COMPLETE to CQ entry AW | 24 cycles | 12 cycles, both builds | `make test` (`top_latency_*`) |
| 4 KiB random reads, 64 queues at depth 64, 533-cycle reads, 20,000 commands | 170 cycles per command | 129.0 cycles per command, enterprise | `make test-release` (`top_perf_rand_read_full_enterprise`) |
| 128 KiB sequential writes from PRP lists | 90% host read port use | 99.3%, enterprise | `make test` (`top_perf_seq_write_enterprise`) |
| 4 KiB random reads with PI, 4096+8 type 1, separate metadata, every check, 64 queues at depth 64, 533-cycle reads, 20,000 commands | 170 cycles per command | 130.2 cycles per command | `make test-release` (`top_perf_rand_read_full_pi_enterprise`) |
| 128 KiB sequential writes with PI, 512+8 type 1 extended, every check | 90% host read port use | 96.3% with DATA requests of 4 blocks | `make test` (`top_perf_seq_write_pi_enterprise`) |
| Weighted round robin shares (HPW 3, MPW 1, LPW 0) | within 3% | 0.579, 0.282, 0.139 against 0.571, 0.286, 0.143 | `make test` (`top_wrr_enterprise`) |
| Weighted round robin shares, three weight settings up to 255/63/7 and AB 0, 2, 7 | within 3% | largest difference 0.008 (0.776, 0.192, 0.032 against 0.780, 0.195, 0.024, weights 255/63/7 with AB 7) | `make test` (`top_wrr_classes_enterprise`) |
| Line and branch coverage of `rtl/`, both builds | 90% each | 99.3% of lines (5,307 of 5,345), 97.8% of branch arms (2,352 of 2,404), with 11 lines and 11 arms waived (`dv/coverage_waivers.txt`), 91 of 91 covergroup bins hit, 143 runs passed, in 5,855 s with three jobs (see `doc/verification.rst`) | `make coverage` |
| CI wall time on two cores | half an hour | 1,670 s on two cores (`taskset -c 0,1`) shared with another job, 315 passed and 0 failed, 2,241 s of processor time (see the CI run time below) | `.ci/run` |
| Setup slack at 533 MHz, slow corner, before layout | 0 ps or more, with 100 ps aimed at | boot -71 ps, enterprise at 64 queue pairs -112 ps, enterprise at 512 queue pairs -98 ps (missed) | `make synth` |
| Layout of the boot build and the enterprise build at 64 queue pairs | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | met by both (see the layout results) | `make pnr` |

`make synth` synthesizes on the memory macros, with the slow-corner regular-threshold cells and the macros' own Liberty timing. The macros count as cells, and their Liberty area is included.

| Build | Cells | Registers | Area (um2) | Macros | Worst setup slack | Worst paths |
|---|---|---|---|---|---|---|
| Boot | 357,920 | 90,423 | 101,849 | 185 | -71 ps | read pointer of the fetch unit's claim order FIFO to its deleting-ID flags (`u_fetch.u_claim.u_order.rd_ptr_q` to `u_fetch.id_deleting_q`) |
| Enterprise, 64 queue pairs | 395,731 | 97,462 | 197,643 | 566 | -112 ps | level of the firmware event FIFO of `u_beif.u_apb` to itself, then to the FIFO words (-69 ps) |
| Enterprise, 512 queue pairs | 460,235 | 104,347 | 238,664 | 699 | -98 ps | bypass select of the CQ pointer RAM to the short flag, released count and room of CQ pipe stage C (`u_qctx.u_cqpipe.c_short_q`, `c_released_q` at -87 ps, `c_room_q` at -81 ps), then the owed give-back of SQ pipe stage C (-42 ps) |

Slacks are before layout, with ideal clocks, wires estimated by fan-out and the buffer trees to macro pins estimated as `tools/README.rst` says.

## Continuous integration

CI runs `.ci/run`: the lint and elaboration targets side by side, then `make test`, `make mutants` and `make formal` in turn, each on every core (`JOBS` and `FORMAL_JOBS` default to `nproc`) and longest entries first. The run ends with `N passed, N failed` over all targets, and a target that fails without a tally counts as one failure.

### CI run time

CI aims at half an hour and must end within an hour on two cores. The figures are of one run of `.ci/run` in a clean clone with an empty `HOME`, pinned to two cores (`taskset -c 0,1`) of an eight-core machine whose other cores ran synthesis and single tests. It took 2,746 s and ended with 365 passed and 1 failed: the guard CRC proof, whose ABC engine did not start before the row's limit while a second engine held both job slots. That engine has since been removed, and `make formal` of the present scripts, run again in a clean clone with an empty `HOME` on two cores (`taskset -c 2,3`), passed 69 of 69 in 504 s, the CRC proof in a few seconds. The full run was of the commit before two later changes: the CRC proof's engines, and the boot build's FTL command queue in `hn_beif`, after which lint, elaboration, the 26 unit and top-level tests that pass through that queue (`unit_beif*`, the `smoke`, `rand_mix`, `en_clear`, `latency`, `reset_full` and `pi_table` rows of both builds with their macro rows, and `top_pi_rand_mix_enterprise`) and the `beif` mutant rows were run again and passed. The rest of `make test` and `make mutants` was not run again.

| Target | Entries | Processor time | Wall time, two cores |
|---|---|---|---|
| lint and elaboration | 9 | 77 s | 49 s |
| `make test` | 212 tests | 2,385 s | 1,235 s |
| `make mutants` | 76 mutant rows and equivalence proofs | 668 s | 383 s |
| `make formal` | 57 proofs, 12 simulations | 1,557 s | 1,076 s |
| `.ci/run` | 365 passed, 1 failed | 4,687 s | 2,746 s |

What CI does not run is in `make release`, which every commit to be released passes:

- `make coverage`, because its Verilator builds of the two top levels take about 500 s each and its top-level runs up to 15 times as long as in the simulator.
- The tracker's `bmc` and `bmc_inv`, which check to 18 and 12 cycles what its induction groups prove without a bound in CI.
- The completion engine's `prove_tags`, `prove_write` and `cover_deep` in both builds (the enterprise rows `ent_prove_tags`, `ent_prove_write` and `ent_cover`), each a few minutes, and the PRP-list CQ pipe's `list_prove_b_model` and `list_prove_c` (about 400 s and 270 s).
- The 14 contiguous CQ pipe groups of the enterprise build (`ent_prove_*` but `ent_prove_progress`), whose properties the PRP-list harness proves in CI on the same pipe.
- The three tests of `dv/release_tests.list`: `top_qlist_wrap_enterprise` (about 120 s), `top_perf_rand_read_full_enterprise` (132 s, which CI runs on 3,000 commands against the same limit) and `top_perf_seq_write_enterprise_macro` (35 s).

On the present RTL `make formal-release` passed every proof and simulation (88 passed, 0 failed: 78 proofs and 10 simulations, in 1,880 s with two jobs), `make test-release` its three tests (3 passed, 0 failed, with 129.0 cycles per command over 20,000 random reads) and `make coverage` its runs and checks (146 passed, 0 failed).

## Layout

The boot build and the enterprise build at 64 queue pairs (`NAME` is `boot` or `enterprise_ioq64`) are placed and routed whole on ASAP7 by the OpenROAD flow scripts, from the synthesis netlist. The full enterprise build at 512 queue pairs is taken through global routing only (`make pnr-grt-enterprise`). All three use one config (`syn/pnr/config.mk`) and the SDC of synthesis (`syn/hn_top.sdc`), and are timed at the slow (WC) and fast (BC) corners, with the macros' typical model at both. `make pnr` runs outside CI, one layout at a time on every core (`PNR_NUM_CORES`, by default `nproc`). For each design it runs synthesis, the layout, the report, the equivalence checks and two gate-level runs, with a PASS or FAIL line for each step, then `N passed, N failed`. `make pnr-resume-NAME` goes on from the last finished flow step.

These settings differ from the flow's defaults:

- `CORE_UTILIZATION` 45 with aspect ratio 1 and `PLACE_DENSITY` 0.60, which leave over half the core to routing and buffers around the macros. At 50% the enterprise build at 64 queue pairs stopped in global routing beside the completion engine's payload macros in a corner of the die.
- `MACRO_PLACE_HALO` 2 2, the halo that the RAM plan counts, and `GDS_ALLOW_EMPTY` for the macros, which have no GDS.
- Recovery and removal checks are off in the floorplan and global placement steps (`syn/pnr/data_pins_only.tcl`), because the reset net stays unbuffered until repair_design after global placement.
- The port delays, given against a virtual clock `clk_io` with separate minimum and maximum values on every port, are moved onto `clk` before the clock tree is built (`syn/pnr/ports_on_tree.tcl`), measured from the register nearest the middle of the core. Each corner then times the ports with its own insertion delay, which a virtual clock cannot do.
- Setup checks have 50 ps of clock uncertainty (40 ps of jitter and 10 ps for the clock wires, which are estimated until routing). Hold checks have 10 ps, because launch and capture share one edge and the jitter does not count.

### Equivalence

The equivalence checker cannot take the whole design at once, so the netlists are proved in parts:

- Synthesis keeps each unit as a module with no logic across its ports, and inside `hn_fetch` its claim and dispatch stages (`hn_fetch_claim`, `hn_fetch_disp`) as well. Each module of `hn_top_units.v` is proved equal to the RTL of that module alone, with the modules it holds as black boxes on both sides. The glue of `hn_top` is proved with every unit a black box (`make pnr-equiv_units-NAME`).
- The flat synthesis netlist (`make pnr-equiv_synth-NAME`) and the routed netlist (`make pnr-equiv_layout-NAME`) are proved equal to `hn_top_units.v` gate by gate, with registers paired by instance name.

The module proofs start after four clocks of reset, and the memory macros are compared at their pins. Only a proof that ends with an answer passes. `tools/README.rst` describes how the checker is run.

### Layout results

Both layouts are of the present RTL and meet every pass criterion of `make pnr`. The boot build ran on two cores and the enterprise build on three, side by side on a machine of eight cores that was running `make coverage` on the rest.

| Figure | Target | Boot | Enterprise, 64 queue pairs | Make target |
|---|---|---|---|---|
| Cells in the synthesis netlist | | 357,920 (90,423 registers), 185 macros | 395,731 (97,462 registers), 566 macros | `make pnr-synth-NAME` |
| Worst setup slack of the synthesis netlist, before layout | | -71 ps | -112 ps | `make pnr-synth-NAME` |
| Die | | 478.9 x 478.9 um | 670.0 x 670.0 um | `make pnr-layout-NAME` |
| Clock tree latency and skew, as the clock tree step reports them | | 505 to 539 ps, 34.0 ps | 768 to 818 ps, 49.6 ps | `make pnr-layout-NAME` |
| Hold buffers at the clock tree step and after global routing | | 2,548 and 1,890 | 4,775 and 2,324 | `make pnr-layout-NAME` |
| Worst setup / hold slack after the clock tree step | 0 ps or more | WC 370.4 / 19.6 ps, BC 810.3 / 2.1 ps | WC 200.5 / 22.2 ps, BC 784.9 / 9.5 ps | `make pnr-report-NAME` |
| Worst setup / hold slack after global routing | 0 ps or more | WC 373.7 / 31.3 ps, BC 809.7 / 6.8 ps | WC 227.3 / 34.7 ps, BC 810.8 / 8.0 ps | `make pnr-report-NAME` |
| Global routing overflow after repair | | 516 tracks on 505 edges, all with free tracks | 1,308 tracks on 1,294 edges, all with free tracks | `make pnr-layout-NAME` |
| Router DRC violations | 0 | 28,066 after the first pass, 0 at the end | 39,356 after the first pass, 0 at the end | `make pnr-report-NAME` |
| Unrouted nets | 0 | 0 | 0 | `make pnr-report-NAME` |
| Worst setup / hold slack after routing, on extracted parasitics | 0 ps or more | WC 384.0 / 23.5 ps, BC 814.8 / 7.9 ps, no failing endpoint | WC 237.2 / 29.7 ps, BC 814.1 / 14.6 ps, no failing endpoint | `make pnr-report-NAME` |
| Cells after routing, without fill and taps | | 392,856 and 185 macros | 488,355 and 566 macros | `make pnr-report-NAME` |
| GDS | written | written | written | `make pnr-layout-NAME` |
| Layout run time, cores and peak memory | | 926 s on two cores (detailed routing 143 s), 5.2 GB | 1,046 s on three cores (detailed routing 150 s), 6.9 GB | `make pnr-layout-NAME` |
| Equivalence of the synthesis netlist with the RTL, module by module | proved | 16 modules and the top level proved (1 to 136 s each) | 17 modules and the top level proved (1 to 32 s each) | `make pnr-equiv_units-NAME` |
| Equivalence of the flat synthesis netlist with the netlist of units | proved | proved register by register in 21 s | proved register by register in 22 s | `make pnr-equiv_synth-NAME` |
| Equivalence of the routed netlist with the netlist of units | proved | proved register by register in 26 s | proved register by register in 29 s | `make pnr-equiv_layout-NAME` |
| Top-level `smoke` test on the routed netlist | PASS | PASS | PASS | `make pnr-gate_smoke-NAME` |
| Control outputs known after reset from X, routed netlist | all 20 | all 20 known for 2,000 cycles (18 of 20 unknown before reset) | all 20 known for 2,000 cycles (18 of 20 unknown before reset) | `make pnr-gate_xcheck-NAME` |

The full enterprise build at 512 queue pairs does not route with the config of the other two (`make pnr-grt-enterprise`, 1,008 s on three cores). On the present RTL (460,235 cells, -98 ps before layout) at a utilization of 45% the die is 736.3 x 736.3 um, the worst setup / hold slack after the clock tree step is WC 112.0 / 12.6 ps and BC 729.1 / 1.2 ps with a clock tree latency of 490 to 788 ps (298 ps of skew), and global routing stops with 48,948 tracks of overflow on 35,839 edges, 2,276 of them short of tracks. The tightest place, at 156% of what detailed routing can fill, lies among the macros of the tracker's state table (`u_trk.u_state_ram`). Taken on from the same clock tree with `-allow_congestion` added to `GLOBAL_ROUTE_ARGS` (1,140 s on three cores), the congested routes give WC -640.0 / 5.0 ps and BC 94.8 / -56.0 ps after repair, which are figures of detoured estimated wires, not of a layout. On earlier RTL, global routing overflowed by 33,163 tracks at 50% and by 6,235 tracks at 40% (781.0 x 781.0 um), most of it beside the same macros.

## Known issues

No row of the test lists is marked as known to fail. Each line below is a missed target, a part not built or a weakness, with its reason.

- The release checks have not been run on the RTL with end-to-end data protection: `make coverage`, `make formal-release`, `make pnr` and `make synth` of the enterprise build at 512 queue pairs. `make test-release` ran its PI row once (130.2 cycles per command) and not its other rows. The layout, macro and coverage figures of this README are of release 1.0.
- `make synth` on the present RTL: the enterprise build at 64 queue pairs has 506,630 cells (123,202 registers), 236,541 um2 and 665 macros (555 fakeregfile_64x64, 9 fakeregfile_32x46), against 395,731 cells and 566 macros in release 1.0, with a worst setup slack of -121 ps on the existing SQ pipe path and -86 ps on the new host-byte conversion of `hn_prp` (`u_prp.g_host.u_host`), which has to be fixed in the RTL if it still fails after layout. The tracker's PI RAM (2,048 x 144 bits) takes 96 of the new macros, so the die and RAM plan of the enterprise layout have to grow, and the layout at 512 queue pairs, already congested among the tracker's macros, more so. The boot build gives 90,423 registers and 185 macros, as in release 1.0, and 359,157 cells against 357,920 (-37 ps against -71 ps). The cell counts of units whose RTL did not change moved by up to 637 between the two runs.
- Synthesis of each changed unit alone at 533 MHz, with estimated port delays: `hn_pi` +83 ps, the fetch unit's new release paths +196 ps or more, the tracker -107 to -169 ps over six runs against -89 ps before, on existing paths (abort index, state RAM read enable), with +13 ps or more on its new module.
- Sequential writes with PI keep 96.3% of the host read port with DATA requests of 4 blocks of 512+8, but 90.2% with 15 blocks and 73.2% with 32 blocks a request (`+MD_PIECE=N` of `perf_pi_seq_write`). The target fixes no request size. The cause has not been traced.
- In the enterprise build the tracker takes at most one DATA request every 4 cycles, because each waits three cycles for its metadata checks.
- A PI lane takes two cycles for a buffer line that holds more than two metadata record ends (separate metadata of 8 bytes, or of 16 to 24 bytes at some alignments), about 1.5% of a 512+8 separate pass. Inserts share the to-buffer lane's port with its reads (0.936 lines a cycle with 512+8).
- A pass stopped by a controller reset still makes the PI writes of the lines it has read. The specification leaves the buffer bytes of an aborted request undefined.
- The tracker proof builds the boot configuration, so the tracker's PI RAM, its metadata checks and the queues beside its FIFOs are checked in simulation only. The PI engine has no proof besides its CRC step, and its unit test has no row with a random initial state or on the memory macro models.
- With the PI fields carried per request, `hn_prp` of the enterprise build is about 21% larger (unit synthesis), and the PRP engine adds 2 cycles on the request side and 3 on the descriptor side for every request of the enterprise build.

- `make synth` misses 533 MHz on the present RTL by 71 ps (boot), 112 ps (enterprise at 64 queue pairs) and 98 ps (enterprise at 512 queue pairs), and the 100 ps margin aimed at. The worst paths are the fetch unit's deleting-ID flags, the level of the firmware event FIFO and stage C of the SQ and CQ pipes, where the RAM word, the forward select and the pointer sums share one cycle. Both layouts meet setup after routing with over 200 ps to spare, because layout repairs the paths that synthesis builds for area.
- Synthesis spends the slack its own layout estimate shows on area, so near-critical paths come out of the `make synth` timing between about -190 ps and +60 ps and have moved by up to 170 ps between runs. Slack under 100 ps is not a safe margin.
- The macros' Liberty views have a typical corner only, and `make synth` times them at typical beside slow-corner cells. Nets into macro pins are timed with an estimated 40 ps a buffer stage (`tools/README.rst`).
- The enterprise build at 512 queue pairs is not laid out. Its global routing ends with overflow at a utilization of 45% on the present RTL (48,948 tracks), and on earlier RTL at 50% (33,163 tracks) and 40% (6,235 tracks), most of it among the tracker's state macros. Macro columns facing routing channels, wider halos at the tracker's macros, and hardening its units as blocks of the flow were not tried.
- Because the fakeram7 views cover their pins and M4 power straps with one obstruction, the router does not check wires at those pins against the straps, although 47 of the 75 signal pins of fakeram7_256x32 lie 0.024 to 0.054 um from one. This cannot be checked without a layout of the macros.
- On the macros, a write taken by a two-port wrapper in the cycle before `rst_ni` falls is lost with the pending-write register, while the flop array keeps it. No test writes a RAM in that cycle and reads the word after reset.
- A host that never answers a read holds back what waits for it: the flush-all of a controller reset (any request), a shutdown message (an open SQ read), and Delete I/O CQ or SQ of a PRP-list queue (its list or page walk read), with every later command of the queue management engine.
- An FTL that holds back `be_done` holds a controller reset before its table clear (step 4 in `doc/interface.rst`), because the tracker matches queued results by their 4-bit generation alone, so the clear waits until all are taken.
- A queued `be_done` without a data count (of a stale, rejected or aborted DATA request) holds back every tag free until the FTL takes it, not only that of its own tag.
- After an AXI error on an SQ fetch the entries are dropped without giving back their SQ consume and CQ slot. The error is fatal, and the controller reset clears both.
- An Abort's target that was fetched and not yet taken by the FTL always reaches the FTL without `CtlAbort`, the other outcome the specification allows, so `top_abort_states_*` and `top_abort_dispatch_*` see only that one.
- The completion engine keeps at most one post of each CQ in the CQ pipe and posts leave the ring in order, so a post waiting on an older post of its CQ holds back posts of other CQs behind it.
- While entries wait, the interrupt engine takes one in four clocks (133 million a second), because it takes an entry only after three sweep ops in a row. Completions without data that come faster are held back there, and their write responses wait in the manager port ahead of the data mover's. No test measures this rate, and the specification sets none.
- The SQ sleep keeps a sleep bit and bound CQ per SQ in flops. The arbiter of the full enterprise build therefore takes about 52,000 cells against about 22,000 without it. A wake list in RAM would be smaller and is not built.
- The tracker proof assumes that a controller reset clears the tables only once every `be_done` is taken. Its progress bound of 3 cycles leaves out a controller reset and the initializer pass after it, for which the specification gives no bound.
- The completion engine is proved by k-induction in both builds, with CQs of 2 to 4 entries and narrowed entry fields, and in the enterprise build with every I/O CQ a PRP-list CQ whose page answers come in any order. That a woken completion is then posted, and the progress bound of 48 cycles, are checked in simulation only. The proof model never creates or deletes a CQ, so a list CQ deleted and created again with page answers still out is not in it. CI proves groups 8 to 11 on invariants of groups 6 and 7 that only a release run proves.
- The PRP-list CQ pipe proof stands a host model in for the page walker and leaves out the walker's AXI slots and FIFOs and the pick's progress bound. Neither CQ pipe harness checks the entry size, vector and interrupt fields of responses or the bad doorbell event, and the contiguous CQ pipe testbench runs in the boot build only.
- Lines 108 to 113 and 119 to 121 of `rtl/mport/hn_mport.sv` and 79 to 80 of `rtl/fetch/hn_fetch_room.sv` are waived in `dv/coverage_waivers.txt`. They are function arms that end in `return`, and Verilator 5.052 places an arm's count after the jump that the return becomes, so it never counts them. A copy of the module built with the options of the coverage build counted the same arms once each arm assigned a result ahead of a single return. The functions were left as they are, so `make coverage` does not measure these arms.
- Proof limits are wall-clock limits, so a heavily loaded machine can stop a proof that passes on an idle one.
- Of the 68 mutants, m19 and m23 survive and are waived, which is the limit of two (reasons in `dv/mutants/known.tsv`).
