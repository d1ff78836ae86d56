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

The release is 1.1: release 1.0 with end-to-end data protection in the enterprise build. On its RTL, tests and scripts `.ci/run` passed (369 passed, 0 failed), and so did `make test-release`, `make formal-release`, `make coverage`, `make synth` for the three builds, and every step of `make pnr` for the boot build and the enterprise build at 64 and at 512 queue pairs: all three layouts meet the pass criteria with a GDS, their routed netlists are proved equal to the RTL, and the smoke test, the reset check and, in the enterprise builds, the PI test `pi_checks` pass on them. No data corruption is known, and no hang other than the waits on a host or an FTL that stops answering.

The RTL on the main line has moved on from release 1.1. It adds the first part of SR-IOV virtual functions (not yet a feature, see the known issues), a to-buffer PI pass that runs while its request lands, shorter paths for timing, PRP lists read from the release of their command, data reads paced to the host's read latency, and mends of the data write address, the list page pointer after a hinted list read, the merging of entries into MSI-X messages (now by the cycle stamp of each write response), DATA requests in the fatal state and the vector limit of Create I/O CQ. On the present RTL `.ci/run` passed (455 passed, 0 failed), and so did `make test-release`, `make formal-release`, `make synth` for the three builds (the first step of `make pnr` for each) and every step of `make pnr` for the three designs, whose layouts meet the pass criteria. `make coverage` was not run on it.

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

In the enterprise build firmware writes the format of each namespace over APB, the block resolves it for every Read, Write and Compare, converts the FTL's DATA requests to host bytes, moves interleaved or separate metadata, and checks or inserts the guard, application tag and reference tag of every block on the data buffer (`hn_pi`, two lanes of one buffer line a cycle). The ports, registers, admin commands, statuses and reset behaviour are specified in `doc/interface.rst`, which also specifies SR-IOV virtual functions of the enterprise build ahead of their RTL. The register header for software is `sw/hn_regs.h`. The review of the architecture is kept in `doc/design_review.rst`, the queue protocol model check in `doc/model.rst`, the test plan in `doc/verification.rst` and the proofs in `doc/formal.rst`.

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
make pnr            # layout, equivalence and gate-level runs of the boot build and the enterprise build at 64 and 512 queue pairs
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
| fakeram7_2048x39 | 0 | 4 | 4 |
| fakeram7_128x64 | 0 | 0 | 8 |
| fakeram7_64x28 | 5 | 5 | 0 |
| fakeregfile_64x64 | 132 | 475 | 613 |
| fakeregfile_32x46 | 5 | 19 | 19 |
| Total | 206 | 599 | 740 |
| Macro area, without halos | 54,320 um2 | 160,823 um2 | 195,576 um2 |

In the enterprise build the PI part of the tracker record (2,048 words of 144 bits) is a one-port RAM of four fakeram7_2048x39 (13,548 um2), and the PI engine's slot table (32 words) takes three fakeregfile_32x46. As a two-port RAM the record took 96 fakeregfile_64x64 (22,472 um2).

## Measured results

The targets are the requirements' figures.

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Idle tail doorbell to first fetch AR | 20 cycles | 16 cycles boot, 17 enterprise (one stage of doorbell translation) | `make test` (`top_latency_*`) |
| Idle FTL COMPLETE to CQ entry AW | 24 cycles | 13 cycles, both builds | `make test` (`top_latency_*`) |
| 4 KiB random reads, 64 queues at depth 64, 533-cycle reads, 20,000 commands | 170 cycles per command | 129.0 cycles per command, enterprise (129.2 on the 3,000 commands of `top_perf_rand_read_enterprise`) | `make test-release` (`top_perf_rand_read_full_enterprise`) |
| 128 KiB sequential writes from PRP lists, four SQs at depth 8, 533-cycle reads, FTL answering at once, DATA requests of 4 KiB in offset order | 90% host read port use | 99.9% boot, 100.0% enterprise, and 99.9% and 100.0% with the whole buffer | `make test` (`top_perf_seq_write_533_4k_*`, `top_perf_seq_write_533_whole_4k_*`) |
| The same with DATA requests of 16 KiB | 90% host read port use | 97.2% boot, 97.3% enterprise, and 99.5% and 99.8% with the whole buffer | `make test` (`top_perf_seq_write_533_16k_*`, `top_perf_seq_write_533_whole_16k_*`) |
| The same with DATA requests of 16 KiB and reads answered in 133 to 933 cycles (boot) or 283 to 783 cycles (enterprise), not the target's condition | none | 98.5% boot, 99.5% enterprise | `make test` (`top_perf_seq_write_spread_16k_*`) |
| The same with PI, type 1, every check, 4 KiB and 16 KiB of LBA data a DATA request: 512+8 extended, 512+8 separate, 4096+8 separate | 90% host read port use | 55.0% and 57.1%, 55.1% and 56.4%, 54.9% and 56.8% (missed) | `make test` (`top_perf_seq_write_533_pi*_enterprise`) |
| 4 KiB random reads with PI, 4096+8 type 1, separate metadata, every check, 64 queues at depth 64, 533-cycle reads, 20,000 commands | 170 cycles per command | 130.2 cycles per command (130.5 on the 3,000 commands of `top_perf_rand_read_pi_enterprise`) | `make test-release` (`top_perf_rand_read_full_pi_enterprise`) |
| 128 KiB sequential writes against a fast host (reads answered in 4 to 40 cycles, one SQ, the FTL's own request sizes), not the target's condition | none | 99.9% without PI, enterprise | `make test` (`top_perf_seq_write_fasthost_enterprise`) |
| The same with PI, 512+8 type 1 extended, every check, by blocks a DATA request, fast host | none | 90.5% (1), 96.3% (4), 92.1% (15), 96.6% (32), 76.0% (126, the whole buffer), 73.6% (118) | `make test` (`top_perf_seq_write_fasthost_pi_b1_enterprise`, `_pi_enterprise`, `_b15_`, `_b32_`, `_b126_`, `_b118_`) |
| The same with separate metadata, 512+8, fast host | none | 95.7% (1), 97.5% (4), 96.3% (15), 96.5% (32), 76.3% (126), 74.0% (118) | `make test` (`top_perf_seq_write_fasthost_pi_sep_b*_enterprise`) |
| The same with separate metadata, 4096+8, fast host | none | 96.6% (1), 96.7% (4), 75.2% (15, the whole buffer), 73.6% (14) | `make test` (`top_perf_seq_write_fasthost_pi_4k_sep_b*_enterprise`) |
| Weighted round robin shares (HPW 3, MPW 1, LPW 0) | within 3% | 0.584, 0.279, 0.138 against 0.571, 0.286, 0.143 | `make test` (`top_wrr_enterprise`) |
| Weighted round robin shares, three weight settings up to 255/63/7 and AB 0, 2, 7 | within 3% | largest difference 0.007 (0.787, 0.192, 0.021 against 0.780, 0.195, 0.024, weights 255/63/7 with AB 7) | `make test` (`top_wrr_classes_enterprise`) |
| Line and branch coverage of `rtl/`, both builds, on the RTL of release 1.1 (not run since) | 90% each | 99.4% of lines (6,215 of 6,253), 98.1% of branch arms (2,698 of 2,749), with 11 lines and 11 arms waived (`dv/coverage_waivers.txt`), 191 of 191 covergroup bins hit (100 of them PI bins), 173 runs passed, in 4,121 s with four jobs (see `doc/verification.rst`) | `make coverage` |
| CI wall time on two cores | half an hour | 3,213 s on two cores (`taskset -c 0,1`), 471 passed and 0 failed, 6,337 s of processor time (missed, see the CI run time below) | `.ci/run` |
| Setup slack at 533 MHz, slow corner, before layout | 0 ps or more, with 100 ps aimed at | boot -3 ps, enterprise at 64 queue pairs -148 ps, enterprise at 512 queue pairs -112 ps (missed) | `make synth` (run for each design as the first step of `make pnr`) |
| Layout of the boot build and the enterprise build at 64 and 512 queue pairs | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | met by all three (see the layout results) | `make pnr` |

`make synth` synthesizes on the memory macros, with the slow-corner regular-threshold cells and the macros' own Liberty timing. The macros count as cells, and their Liberty area is included.

| Build | Cells | Registers | Area (um2) | Macros | Worst setup slack | Worst paths |
|---|---|---|---|---|---|---|
| Boot | 381,260 | 93,769 | 108,971 | 206 | -3 ps | SQ pipe page count into its pointer RAM, built in flops (`u_qctx.u_sqpipe.c_to_page_q` to `u_ptr_ram`), then the fetch unit (+82 ps), the PRP engine (+82 ps) and the data mover (+92 ps) |
| Enterprise, 64 queue pairs | 546,276 | 130,687 | 238,504 | 599 | -148 ps | register block function select into the admin queue registers (`u_regs.fn_q` to `acq_q`), then the PI engine (-111 ps), the SQ pipe (-100 ps), the fetch unit (-86 ps) and the tracker (-79 ps) |
| Enterprise, 512 queue pairs | 652,360 | 144,738 | 287,333 | 740 | -112 ps | SQ pipe pointer RAM read to the claim's available count (`u_qctx.u_sqpipe.u_ptr_ram` to `c_avail8_q`), then the PRP engine's buffer mapping (-110 ps, `u_prp.g_map.u_map.md_phase_q` to `buf_q`), the interrupt engine (-42 ps) and the PI engine (-40 ps) |

Slacks are before layout, with ideal clocks, wires estimated by fan-out and the buffer trees to macro pins estimated as `tools/README.rst` says.

## Continuous integration

CI runs `.ci/run`: the lint and elaboration targets side by side, then `make test`, `make mutants` and `make formal` in turn, each on every core (`JOBS` and `FORMAL_JOBS` default to `nproc`) and longest entries first. The run ends with `N passed, N failed` over all targets, and a target that fails without a tally counts as one failure.

### CI run time

CI aims at half an hour and must end within an hour on two cores. The figures are of one run of `.ci/run` on the present RTL and tests, in a clean clone with an empty `HOME`, pinned to two cores (`taskset -c 0,1`) of a machine of eight cores whose other cores built and ran `make coverage` for the first half hour of the run. It took 3,213 s and ended with 471 passed and 0 failed, within the hour and over the half hour aimed at. The same tree less the four new PRP rows took 2,957 s on an idle machine.

| Target | Entries | Processor time | Wall time, two cores |
|---|---|---|---|
| lint and elaboration | 9 | 49 s | 31 s |
| `make test` | 307 tests, 17 of them `known` | 3,264 s | 1,641 s |
| `make mutants` | 93 mutant rows, 86 tallied (killed rows and equivalence proofs) | 619 s | 333 s |
| `make formal` | 70 proofs, 16 simulations | 2,405 s | 1,207 s |
| `.ci/run` | 471 passed, 0 failed | 6,337 s | 3,213 s |

What CI does not run is in `make release`, which every commit to be released passes:

- `make coverage`, because its Verilator builds of the two top levels take about 500 s each and its top-level runs up to 15 times as long as in the simulator.
- The tracker's `bmc` and `bmc_inv`, which check to 18 and 12 cycles what its induction groups prove without a bound in CI.
- The completion engine's `prove_tags`, `prove_write` and `cover_deep` in both builds (the enterprise rows `ent_prove_tags`, `ent_prove_write` and `ent_cover`), each a few minutes, and the PRP-list CQ pipe's `list_prove_b_model` and `list_prove_c` (about 400 s and 270 s).
- The 15 contiguous CQ pipe groups of the enterprise build (`ent_prove_*` but `ent_prove_progress`, with `ent_prove_s` of the sums stage), whose properties the PRP-list harness proves in CI on the same pipe.
- The enterprise tracker's `ent_bmc` (18 cycles) and `ent_cover`, and the PI engine's lane covers and bounded progress proofs (`lane_tb_cover`, `lane_fb_cover`, `lane_tb_progress`, `lane_fb_progress`, each about 200 s to 300 s).
- The four tests of `dv/release_tests.list`: `top_qlist_wrap_enterprise` (99 s), `top_perf_rand_read_full_enterprise` (117 s) and `top_perf_rand_read_full_pi_enterprise` (90 s), which CI runs on 3,000 commands against the same limit, and `top_perf_seq_write_fasthost_enterprise_macro` (29 s), in the run of `make test-release` given below.

On the RTL of release 1.1 `make formal-release`, `make test-release` and `make coverage` passed. On the present RTL `make formal-release` passed every proof and simulation (117 passed, 0 failed: 101 proofs and 16 simulations, in 17 minutes with up to eight jobs on six cores, beside `make test-release` on the other two), and `make test-release` passed its four tests (4 passed, 0 failed, 207 s with two jobs: 129.0 cycles per command over 20,000 random reads, 130.2 with PI). `make coverage` was not run on it.

## Layout

The boot build and the enterprise build at 64 and at 512 queue pairs (`NAME` is `boot`, `enterprise_ioq64` or `enterprise`) are placed and routed whole on ASAP7 by the OpenROAD flow scripts, from the synthesis netlist. All three use one config (`syn/pnr/config.mk`) and the SDC of synthesis (`syn/hn_top.sdc`), and are timed at the slow (WC) and fast (BC) corners, with the macros' typical model at both. `make pnr` runs outside CI, one layout at a time on every core (`PNR_NUM_CORES`, by default `nproc`). For each design it runs synthesis, the layout, the report, the equivalence checks and the gate-level runs (the smoke test and the reset check, and in the enterprise builds the PI test `pi_checks`), with a PASS or FAIL line for each step, then `N passed, N failed`. `make pnr-resume-NAME` goes on from the last finished flow step, and `make pnr-grt-NAME` stops after global routing. The flow keeps the database of every step, about 11 GB for the boot build, 20 GB at 64 queue pairs and 24 GB at 512, so `make pnr` needs about 60 GB of free disk.

`make synth`, `make pnr` and every `pnr-*` target read these variables, and stop at once with the variable's name when the flow or the platform is not where it points:

| Variable | Must point at | Default |
|---|---|---|
| `FLOW_HOME` | the `flow` folder of OpenROAD-flow-scripts, which holds its `Makefile` and `platforms/asap7` | none, it must be set |
| `PLATFORM_DIR` | the ASAP7 platform whose Liberty, LEF and `setRC.tcl` synthesis reads | `$(FLOW_HOME)/platforms/asap7` |
| `PNR_NUM_CORES`, `SYN_NUM_CORES` | cores for layout and synthesis | `nproc` |
| `PNR_DESIGNS` | the designs `make pnr` lays out | `boot enterprise_ioq64 enterprise` |

The synthesis, layout and equivalence tools themselves are named in `tools/tools.mk`.

These settings differ from the flow's defaults:

- `CORE_UTILIZATION` 45 with aspect ratio 1 and `PLACE_DENSITY` 0.60, which leave over half the core to routing and buffers around the macros, and `MACRO_PLACE_HALO` 2 2, the halo that the RAM plan counts.
- The enterprise builds take `CORE_UTILIZATION` 35, `PLACE_DENSITY` 0.50 and `MACRO_PLACE_HALO` 4 4, because the wires among the register files of the tracker and the completion engine do not fit in less room: at 64 queue pairs, with the settings above and at 40% and 0.55, global routing ended with congestion there, and at 35% and 0.50 with 2 um halos detailed routing left 686 violations on M6 over the completion engine's payload macros; at 512 queue pairs, on the RTL of release 1.0 and before it, global routing ended with overflow at 40%, 45% and 50% with 2 um halos, most of it among the tracker's state macros.
- The boot build repairs hold to 10 ps (`HOLD_SLACK_MARGIN`), because with no margin the routed wires left a write data pin of a register file macro in the fetch unit 2.2 ps short of its hold time at BC.
- `GDS_ALLOW_EMPTY` for the macros, which have no GDS.
- Recovery and removal checks are off in the floorplan and global placement steps (`syn/pnr/data_pins_only.tcl`), because the reset net stays unbuffered until repair_design after global placement.
- The port delays, given against a virtual clock `clk_io` with separate minimum and maximum values on every port, are moved onto `clk` before the clock tree is built (`syn/pnr/ports_on_tree.tcl`), measured from the register nearest the middle of the core. Each corner then times the ports with its own insertion delay, which a virtual clock cannot do.
- Setup checks have 50 ps of clock uncertainty (40 ps of jitter and 10 ps for the clock wires, which are estimated until routing). Hold checks have 10 ps, because launch and capture share one edge and the jitter does not count.

### Equivalence

The equivalence checker cannot take the whole design at once, so the netlists are proved in parts:

- Synthesis keeps each unit as a module with no logic across its ports, and inside `hn_fetch` its claim and dispatch stages (`hn_fetch_claim`, `hn_fetch_disp`) as well. Each module of `hn_top_units.v` is proved equal to the RTL of that module alone, with the modules it holds as black boxes on both sides. The glue of `hn_top` is proved with every unit a black box (`make pnr-equiv_units-NAME`).
- The flat synthesis netlist (`make pnr-equiv_synth-NAME`) and the routed netlist (`make pnr-equiv_layout-NAME`) are proved equal to `hn_top_units.v` gate by gate, with registers paired by instance name.

The module proofs start after four clocks of reset, and the memory macros are compared at their pins. Only a proof that ends with an answer passes. `tools/README.rst` describes how the checker is run.

### Layout results

The three layouts are of the present RTL and meet every pass criterion of `make pnr`. Each design ran as `make pnr` with `PNR_DESIGNS` naming it, side by side on a machine of eight cores that also ran simulations: the boot build with two cores and the enterprise builds with three each (`PNR_NUM_CORES`), and `PNR_EQUIV_JOBS` of 2. Every step of each passed (6 passed for the boot build, 7 for each enterprise build).

| Figure | Target | Boot | Enterprise, 64 queue pairs | Enterprise, 512 queue pairs | Make target |
|---|---|---|---|---|---|
| Cells in the synthesis netlist | | 381,260 (93,769 registers), 206 macros | 546,276 (130,687 registers), 599 macros | 652,360 (144,738 registers), 740 macros | `make pnr-synth-NAME` |
| Worst setup slack of the synthesis netlist, before layout | | -3 ps | -148 ps | -112 ps | `make pnr-synth-NAME` |
| Die | | 495.5 x 495.5 um | 833.4 x 833.4 um | 914.8 x 914.8 um | `make pnr-layout-NAME` |
| Clock tree latency and skew, as the clock tree step reports them | | 444.2 to 478.5 ps, 34.3 ps | 692.3 to 747.7 ps, 55.4 ps | 840.5 to 884.4 ps, 43.9 ps | `make pnr-layout-NAME` |
| Hold buffers at the clock tree step and after global routing | | 3,210 and 1,625 | 6,380 and 4,326 | 5,477 and 3,024 | `make pnr-layout-NAME` |
| Worst setup / hold slack after the clock tree step | 0 ps or more | WC 338.7 / 28.4 ps, BC 824.4 / 10.1 ps | WC 145.4 / 43.3 ps, BC 709.8 / 3.1 ps | WC 94.7 / 32.4 ps, BC 664.9 / 0.1 ps | `make pnr-report-NAME` |
| Worst setup / hold slack after global routing | 0 ps or more | WC 324.2 / 27.6 ps, BC 822.9 / 16.6 ps | WC 205.2 / 44.4 ps, BC 781.4 / 15.8 ps | WC 56.6 / 32.1 ps, BC 697.5 / 14.3 ps | `make pnr-report-NAME` |
| Global routing overflow after repair | | 559 tracks on 549 edges, all with free tracks | 1,741 tracks on 1,734 edges, all with free tracks | 1,414 tracks on 1,394 edges, all with free tracks | `make pnr-layout-NAME` |
| Router DRC violations | 0 | 28,280 after the first pass, 0 at the end | 41,155 after the first pass, 0 at the end | 56,216 after the first pass, 0 at the end | `make pnr-report-NAME` |
| Unrouted nets | 0 | 0 | 0 | 0 | `make pnr-report-NAME` |
| Worst setup / hold slack after routing, on extracted parasitics | 0 ps or more | WC 366.7 / 30.2 ps, BC 825.4 / 14.3 ps, no failing endpoint | WC 247.4 / 37.2 ps, BC 814.7 / 8.4 ps, no failing endpoint | WC 191.9 / 41.0 ps, BC 787.7 / 4.6 ps, no failing endpoint | `make pnr-report-NAME` |
| Cells after routing, without fill and taps | | 416,668 and 206 macros | 664,928 and 599 macros | 802,641 and 740 macros | `make pnr-report-NAME` |
| Cell and macro area after routing | | 112,231 um2, of which 54,320 um2 of macros | 250,279 um2, of which 160,823 um2 of macros | 301,990 um2, of which 195,576 um2 of macros | `make pnr-report-NAME` |
| GDS | written | written | written | written | `make pnr-layout-NAME` |
| Layout run time, cores and peak memory | | 1,064 s on two cores, 5.3 GB | 1,377 s on three cores, 7.9 GB | 1,550 s on three cores, 9.8 GB | `make pnr-layout-NAME` |
| Equivalence of the synthesis netlist with the RTL, module by module | proved | 16 modules and the top level proved (1 to 87 s each) | 18 modules, `hn_pi` among them, and the top level proved (2 to 60 s each) | 18 modules, `hn_pi` among them, and the top level proved (1 to 61 s each) | `make pnr-equiv_units-NAME` |
| Equivalence of the flat synthesis netlist with the netlist of units | proved | proved register by register in 14 s | proved register by register in 15 s | proved register by register in 17 s | `make pnr-equiv_synth-NAME` |
| Equivalence of the routed netlist with the netlist of units | proved | proved register by register in 26 s | proved register by register in 21 s | proved register by register in 26 s | `make pnr-equiv_layout-NAME` |
| Top-level `smoke` test on the routed netlist | PASS | PASS | PASS | PASS | `make pnr-gate_smoke-NAME` |
| Control outputs known after reset from X, routed netlist | all 21 | all 21 known for 2,000 cycles (18 of 21 unknown before reset) | all 21 known for 2,000 cycles (18 of 21 unknown before reset) | all 21 known for 2,000 cycles (18 of 21 unknown before reset) | `make pnr-gate_xcheck-NAME` |
| Top-level `pi_checks` test on the routed netlist | PASS | no PI engine | PASS | PASS | `make pnr-gate_pi-NAME` |

## Known issues

Seventeen rows of `dv/tests.list` are marked `known`: six sequential write measurements with PI against 533-cycle reads, six with PI against the fast host at the largest request sizes, and five SR-IOV tests of parts not built yet (each named below). Each line below is a missed target, a part not built or a weakness, with its reason.

- SR-IOV virtual functions are specified in `doc/interface.rst` and built only in part, so the README does not list them as a feature. Built and tested at the top level (`top_sriov_*` rows that are not `known`): the partition table with every refusal rule, the per-function arbitration and coalescing registers, per-function CC, AQA, ASQ and ACQ with the doorbell translation and its count check, the VF view of the CMB window, per-function MSI-X tables, PBA, enable and function mask with the function on each message, and the vector initializer. Not built: the VF enable (a VF's CSTS.RDY stays 0), function and local queue numbers in the queue contexts, per-function page and entry sizes, Feature 07h per function, the function pick and in-flight limits, admin tags per function (the enterprise build still holds 16 admin tags for all admin SQs, where the specification gives 8 to each function), the function of each manager transaction (every `m_axi` user field is 0), the function reset, FLR and `cfg_flr_done_o`, per-function fatal state and shutdown, and the wait of a Delete I/O SQ in its SQ context (the admin engine waits for each Delete before its next command, in both builds). In the enterprise build CC.EN cleared on the PF still runs the whole-controller reset with `CtlFlushAll`, where the specification gives a function reset with `CtlFlushFn`. The five `known` rows `top_sriov_vf_io`, `top_sriov_pf_offset`, `top_sriov_flr_idle`, `top_sriov_vf_enable_clear` and `top_sriov_limit` (enterprise) fail for these reasons. The mutant table has no rows drawn on the new SR-IOV lines yet.
- With PI, 128 KiB sequential writes from PRP lists against 533-cycle reads get 54.9% to 57.1% of the read port (the six `known` rows `top_perf_seq_write_533_pi*_enterprise`). At most 32 read bursts of requests with a PI pass are open at once, because each keeps its read ID until its lines have landed, and the to-buffer lane checks lines in order at the port's rate, so bursts that the host answers out of order hold buffer space until the older ones land. Releasing the read IDs at the last beat took the 4 KiB rows of separate metadata above 90% but the passing fast-host rows below it, because the pass then trails the port by up to 64 bursts, and a window that admits only bursts older than the measured host latency gained 3 to 6 points. Neither is in the RTL. A lane faster than the port, or checks of blocks out of order, would be needed.
- Against the fast host, sequential writes with PI reach 90% up to DATA requests of 32 blocks, but a request that fills the buffer gets 76.0% (126 blocks of 512+8, extended), 76.3% (126 blocks, separate) and 75.2% (15 blocks of 4096+8, separate), and with the FTL model's default setting, which keeps 4 KiB of the buffer for firmware, 73.6%, 74.0% and 73.6% at the largest sizes that fit (118, 118 and 14 blocks). These are the six `known` rows `top_perf_seq_write_fasthost_pi_{b126,b118,sep_b126,sep_b118,4k_sep_b15,4k_sep_b14}_enterprise`. Such a request lets the next start only after its `be_done`, and its pass, which reads one line a cycle, still trails the bursts that the host answered out of order when the last one lands. The rows with the whole buffer use the FTL model option `+FTL_FULL_BUFFER`, which gives the model all 64 KiB.

- End-to-end data protection adds 106,779 cells, 25,413 registers and 7 macros to the enterprise build at 64 queue pairs (`make synth`: 502,510 cells against 395,731 in release 1.0), 75,923 to 76,270 of the cells in the PI engine, whose two lanes each hold a 256-bit CRC stage, per-block check stages and their FIFOs. Its layout needs a die of 813.5 x 813.5 um against 670.0 x 670.0 um in release 1.0, because the wires among the register files of the tracker and the completion engine need 35% utilization and 4 um macro halos to route, and the build at 512 queue pairs one of 884.3 x 884.3 um.
- Synthesis of each changed unit alone at 533 MHz, with estimated port delays: `hn_pi` +83 ps, the fetch unit's new release paths +196 ps or more, the tracker -107 to -169 ps over six runs against -89 ps before, on existing paths (abort index, state RAM read enable), with +13 ps or more on its new module.
- In the enterprise build the tracker takes at most one DATA request every 4 cycles, because each waits three cycles for its metadata checks, and a request waits one cycle more for each tracker record written while its PI word is due to be read, because the PI part of the record is a one-port RAM.
- A PI lane takes two cycles for a buffer line that holds more than two metadata record ends (separate metadata of 8 bytes, or of 16 to 24 bytes at some alignments), about 1.5% of a 512+8 separate pass. Inserts share the to-buffer lane's port with its reads (0.936 lines a cycle with 512+8).
- A pass stopped by a controller reset still makes the PI writes of the lines it has read. The specification leaves the buffer bytes of an aborted request undefined.
- The PI engine's random initial state is tested at the top level only, because the random start of the test rows (`SIM_RANDOM_INIT`) names `hn_top`.
- With the PI fields carried per request, `hn_prp` of the enterprise build is about 21% larger (unit synthesis), and the PRP engine adds 3 cycles on the request side and 3 on the descriptor side for every request of the enterprise build.
- The tracker hints each PRP Read or Write to the PRP engine as its record is written, sized as NLB + 1 blocks of the resolved LBA data size, or of 512 bytes in the boot build, which has no formats. A boot-build FTL with larger blocks gets only part of each list read ahead, and the first request reads the rest. Where a hint's count ends on the last qword of a list page, that qword is used only after the first request parks, and that request reads its line again, because only the request's total tells an entry from a pointer to the next list page. A hint takes only an empty context or one whose last entry a request has taken. A context whose command ends early (aborted, failed, or moved fewer bytes by the FTL) stays until the command's tag is freed, and hints can be dropped meanwhile. The tag is freed three cycles or more after the B handshake of the command's CQ entry, so a list read of the command can still be offered up to seven cycles after that handshake, and longer while earlier write responses, tracker operations or other reads of the manager port wait (the PRP rules of `doc/interface.rst`). The host has seen the entry by then and may have reused the list page. The read's beats are discarded. No top-level test checks this bound, and the testbench's host model takes back a command's list pages when it reads the CQ entry, so a test of it would need that model changed.
- The data mover paces its reads to the mean latency of the reads whose first beat follows a cycle without R, in groups of 16, and to the first such read alone until the first group ends. Such a read can still have waited behind other clients' beats or the host's interleaving, so the mean runs a little above the host's own latency. Latencies are counted modulo 8,192 cycles, so a host slower than that is paced as a fast one. The unit test's stream at 533-cycle reads follows traffic at short latencies and reaches 0.964 of the R channel in `unit_dma` and 0.934 in `unit_dma_ent`, against 1.000 and 0.937 without the pacing. The unit rows `unit_dma_pace*` check the limit against a model of the rule within 4 beats, so a fault of a beat or two in the margin or the times is not caught.
- `make synth` misses 533 MHz on the present RTL in all three builds: by 3 ps (boot), 148 ps (enterprise at 64 queue pairs) and 112 ps (enterprise at 512 queue pairs), against the 100 ps margin aimed at. The leading paths are the SQ pipe's page count into its pointer RAM (boot), the register block's function select into the admin queue registers (64 queue pairs) and the SQ pipe's claim count (512 queue pairs), on RTL that met timing in earlier runs. Slack on such paths has moved by up to about 200 ps between runs of the same RTL. The layouts of the same netlists meet setup at the slow corner with 191.9 ps or more after routing (see the layout results).
- Synthesis spends the slack its own layout estimate shows on area, so near-critical paths come out of the `make synth` timing between about -190 ps and +60 ps and have moved by up to 170 ps between runs. Slack under 100 ps is not a safe margin.
- The macros' Liberty views have a typical corner only, and `make synth` times them at typical beside slow-corner cells. Nets into macro pins are timed with an estimated 40 ps a buffer stage (`tools/README.rst`).
- Because the fakeram7 views cover their pins and M4 power straps with one obstruction, the router does not check wires at those pins against the straps, although 47 of the 75 signal pins of fakeram7_256x32 lie 0.024 to 0.054 um from one. This cannot be checked without a layout of the macros.
- On the macros, a write taken by a two-port wrapper in the cycle before `rst_ni` falls is lost with the pending-write register, while the flop array keeps it. No test writes a RAM in that cycle and reads the word after reset.
- A host that never answers a read holds back what waits for it: the flush-all of a controller reset (any request), a shutdown message (an open SQ read), and Delete I/O CQ or SQ of a PRP-list queue (its list or page walk read), with every later command of the queue management engine.
- An FTL that holds back `be_done` holds a controller reset before its table clear (step 4 in `doc/interface.rst`), because the tracker matches queued results by their 4-bit generation alone, so the clear waits until all are taken.
- A queued `be_done` without a data count (of a stale, rejected or aborted DATA request) holds back every tag free until the FTL takes it, not only that of its own tag.
- After an AXI error on an SQ fetch the entries are dropped without giving back their SQ consume and CQ slot. The error is fatal, and the controller reset clears both.
- In the fatal state the completion engine takes and drops every completion, and the controller reset that follows frees the tags. It knows the fatal state as CSTS.RDY set with posting stopped, which holds because the reset controller stops posting while ready only in the fatal state. A fatal flag in the controls would say so directly.
- An Abort's target that was fetched and not yet taken by the FTL always reaches the FTL without `CtlAbort`, the other outcome the specification allows, so `top_abort_states_*` and `top_abort_dispatch_*` see only that one.
- The completion engine keeps at most one post of each CQ in the CQ pipe and posts leave the ring in order, so a post waiting on an older post of its CQ holds back posts of other CQs behind it. A CQ pipe op takes 4 cycles since the pipe has a stage of its own for the pointer sums, and two ops of one CQ enter it at most every second cycle.
- Each write response carries the cycle stamp it got where it entered the manager port (its B handshake on `m_axi`, or the clock the B merge takes a CMB response), and the interrupt engine counts as covering an entry only a message first offered after that clock. Entries reach the engine two to five clocks after their responses, and it keeps the first offers of the last eight clocks. The completion engine never holds a write response back, because it issues an entry write only while its open writes and the responses waiting for their tag free and SQ retire fit in its response queue of eight. The interrupt engine takes an entry in every clock, also while messages wait for the `msix` port. A message that finds the entry lane's fire queue full (four messages) stays due and goes out when the sweep next reaches its vector, up to `NumVectors` clocks later.
- No port shows the clock in which the write response of a CMB CQ entry returns, so the top-level rows check a CMB CQ with IEN 1 only loosely (`top_intr_cmb_meet_ien_enterprise`). The unit rows `unit_intr_entry_age*` check entries of every age from one to eight clocks.
- The timer sweep of the interrupt engine runs in a lane of its own with a RAM of end ticks, which adds 8 fakeregfile_64x64 to each enterprise build by the wrappers' plan, and the PRP engine's 32 list contexts double its list entry RAM. Synthesized alone (enterprise build, on the macros, with estimated port delays), `hn_intr` takes 34,079 cells against 27,564 before the sweep lane.
- The SQ sleep keeps a sleep bit and bound CQ per SQ in flops. The arbiter of the full enterprise build therefore takes about 52,000 cells against about 22,000 without it. A wake list in RAM would be smaller and is not built.
- The tracker proof assumes that a controller reset clears the tables only once every `be_done` is taken. Its progress bound of 3 cycles leaves out a controller reset and the initializer pass after it, for which the specification gives no bound.
- The completion engine is proved by k-induction in both builds, with CQs of 2 to 4 entries and narrowed entry fields, and in the enterprise build with every I/O CQ a PRP-list CQ whose page answers come in any order. That a woken completion is then posted, and the progress bound of 48 cycles, are checked in simulation only. The proof model never creates or deletes a CQ, so a list CQ deleted and created again with page answers still out is not in it. CI proves groups 8 to 11 on invariants of groups 6 and 7 that only a release run proves.
- The PRP-list CQ pipe proof stands a host model in for the page walker and leaves out the walker's AXI slots and FIFOs and the pick's progress bound. Neither CQ pipe harness checks the entry size, vector and interrupt fields of responses or the bad doorbell event, and the contiguous CQ pipe testbench runs in the boot build only.
- Lines 118 to 123 and 129 to 131 of `rtl/mport/hn_mport.sv` and 79 to 80 of `rtl/fetch/hn_fetch_room.sv` are waived in `dv/coverage_waivers.txt`. They are function arms that end in `return`, and Verilator 5.052 places an arm's count after the jump that the return becomes, so it never counts them. A copy of the module built with the options of the coverage build counted the same arms once each arm assigned a result ahead of a single return. The functions were left as they are, so `make coverage` does not measure these arms.
- Proof limits are wall-clock limits, so a heavily loaded machine can stop a proof that passes on an idle one.
- `.ci/run` took 3,213 s on two cores in its last run, beside coverage builds on the other cores, and 2,957 s on an idle machine before the four new PRP rows (about 37 s of processor time), over the half hour aimed at and 6 to 11 minutes inside the hour it must end in, so a machine a tenth to a fifth slower would miss the hour. The ten sequential write rows without PI against 533-cycle or spread reads take about 240 s of processor time, and the twelve `known` performance rows about 420 s (in the run beside the layouts).
- Of the 93 mutants, m23 survives and is waived (reason in `dv/mutants/known.tsv`), one below the limit of two. Rows m07, m16, m19, m56, m58, m67 and m69 left the table when their lines were rewritten.
