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

The ports, registers, admin commands, statuses and reset behaviour are specified in `doc/interface.rst`. The register header for software is `sw/hn_regs.h`. The review of the architecture is kept in `doc/design_review.rst`, the queue protocol model check in `doc/model.rst`, the test plan in `doc/verification.rst` and the proofs in `doc/formal.rst`.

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

CI runs `.ci/run`, which runs the lint and elaboration targets, then `make test`, `make mutants` and `make formal`, each in turn on every core (`JOBS` and `FORMAL_JOBS` default to `nproc`). The lint and elaboration targets run side by side and count one line each. The other three print their own PASS and FAIL lines with the wall and processor time of each entry, and a tally. The run ends with the wall and processor time of each target and a line `N passed, N failed` that counts them all. A target that fails without a tally, or prints none, counts as one failure.

Every commit that is to be released also passes `make release`, which runs what CI leaves out (see the CI run time below). `make coverage` is one of them, and its figures are those under the measured results.

A test list line is `name file-list top seed status [plusargs]`, in both lists. A proof row of `formal/run.sh` is `file task folder limit set`, where the set is `ci` (run by `make formal` and `make formal-release`) or `release` (run by `make formal-release` only). A row with any other set fails both targets. Both test runners start the tests of `dv/long_tests.txt` first, longest first, and `make formal` starts the proofs with the longest limits first. `make test` compiles each file list, top and set of defines once and runs all its tests from that image. `make coverage` builds each configuration once and starts the runs of a build as soon as it has ended, the enterprise top level first. The commands of the simulator, synthesis and layout tools are kept in `tools/` (see `tools/README.rst`). Test inputs are generated by the testbench, so `dv/tests/` holds no files.

Tests that take more than about two minutes of simulator CPU time are kept out of `dv/tests.list` and listed in `dv/release_tests.list`, in the same format, for release runs. It holds `top_qlist_wrap_enterprise`, the two wraps of 65,536-entry PRP-list queues at 4 KiB and 64 KiB pages.

## Memories

Every RAM sits behind one of two wrappers, `hn_ram_1p` (one port) and `hn_ram_1r1w` (one read and one write port). Both return read data in the cycle after the read and hold it until the next read, write in lanes, and return the old contents when a word is read in the cycle it is written. The wrappers are built in one of two configurations:

- Flops. Every array is a flop array. The mutants, the proofs and the rows of `dv/tests.list` without the `_macro` suffix run this way.
- Macros, with the define `HN_RAM_MACROS` (file list `rtl/common/hn_ram_macros.f`). An array of over 4,096 bits is built from the ASAP7 platform's memory macros where they take less area than flops, and smaller arrays stay in flops. `make synth` runs this way, and so do the `_macro` rows of `dv/tests.list`, which repeat every unit test and a set of top-level tests on the macro models (file lists `dv/macros/unit_*.f`, `dv/tb/tb_boot_macro.f` and `dv/tb/tb_enterprise_macro.f`). `make lint` and `make elab` check both configurations.

Each wrapper picks its macros from its own parameters (`hn_ram_pkg::ram_plan`), so no instance names a macro. Of the shapes that fit its kind, it takes the arrangement of least area, counting each macro with its 2 um placement halo and each flop bit at 0.55 um2 (synthesis of a 64 x 64 flop array):

- One-port wrappers use the fakeram7 macros, two-port wrappers fakeregfile_64x64 and fakeregfile_32x46.
- Macros are stacked for depth. The words past the last full row of macros may go to flops instead of another row, which serves the 65- and 513-entry tables of the enterprise build.
- Each write lane gets columns of its own and is written through their write enables. The fakeram7 macros have no write mask, and the bit mask of the register files is tied high because synthesis builds no buffer trees to macro pins.
- The row read is selected by a one-hot register set with the read. Rows, held data and the bypass below meet in one AND-OR after the macros.
- The macro models leave undefined a read of a register file word at the edge that writes it, because the two clocks of a register file are independent, and any macro output after a cycle without a read. A two-port array therefore writes its macros one cycle late from a pending-write register, and the lanes that land with a read replace the macro data when the addresses match. Every array holds the word read in a register of its own.

These pending-write, landed and held words take 6,248 registers in the boot build, 9,724 at 64 queue pairs and 10,262 in the full enterprise build (counted in the netlists of a `make synth` run before the completion payload grew by one bit and before fakeregfile_128x64 was dropped).

In simulation the flop array of each macro-mapped wrapper runs beside the macros, and an assertion (`macros_match_flops_a`) checks that both give the same word in every lane written since reset. The macro models are in `dv/macros`, written from the macros' LEF and Liberty views and the platform's behavioural description.

All eleven shapes that the wrappers choose from have a LEF and a Liberty view on the platform: fakeram7_64x21, 64x25, 64x28, 64x256, 128x64, 256x32, 256x34, 256x256 and 2048x39, and fakeregfile_32x46 and 64x64. Two shapes of the design have no macro. The PRP entry banks (256 x 64 bits, two-port) are four stacked fakeregfile_64x64, because the platform's one-port fakeram_256x64 cannot serve a read and a write in one cycle. The firmware mailbox (8 x 527 bits) stays in flops, because twelve fakeregfile_32x46 would take more area.

| Wrapper instance | Boot | Enterprise, 64 queue pairs | Enterprise, 512 queue pairs |
|---|---|---|---|
| `u_buf.g_bank[0..7].u_ram` (one-port, 8 lanes) | 256 x 256: 8 fakeram7_256x32 each | same | same |
| `g_cmb.u_cmb.u_ram` (one-port, 8 lanes) | not built | 1,024 x 256: 32 fakeram7_256x32 (4 rows) | same |
| `u_intr.u_table_ram` (one-port) | 33 x 128: 5 fakeram7_64x28 | 65 x 128: 5 fakeram7_64x28, 1 word in flops | 513 x 128: 8 fakeram7_128x64 (4 rows), 1 word in flops |
| `u_cpl.u_payload_ram` | 512 x 96: 16 fakeregfile_64x64 (8 rows) | 2,048 x 96: 64 fakeregfile_64x64 (32 rows) | same |
| `u_cpl.u_wait.u_next_ram` | 512 x 9: flops | 2,048 x 11: 32 fakeregfile_64x64 | same |
| `u_cpl.u_wait.u_sqid_ram` | 512 x 6: flops | 2,048 x 7: 32 fakeregfile_64x64 | 2,048 x 10: 32 fakeregfile_64x64 |
| `u_cpl.u_wait.u_list_ram` | 33 x 18: flops | 65 x 22: flops | 513 x 22: 8 fakeregfile_64x64, 1 word in flops |
| `u_dma.u_rd.u_carry` | 64 x 264: 5 fakeregfile_64x64 | same | same |
| `u_fetch.u_io_rob.u_ram` (2 lanes) | 64 x 512: 8 fakeregfile_64x64 | same | same |
| `u_fetch.u_claim.u_cqid_table` | 33 x 7: flops | 65 x 8: flops | 513 x 11: 8 fakeregfile_64x64, 1 word in flops |
| `u_intr.u_agg_ram` | 33 x 25: flops | 65 x 25: flops | 513 x 25: 8 fakeregfile_64x64, 1 word in flops |
| `u_prp.g_bank[0..3].u_entry_ram` | 256 x 64: 4 fakeregfile_64x64 each | same | same |
| `u_prp.g_sgl.u_sgl.u_walk_ram` | not built | 16 x 274: 6 fakeregfile_32x46 | same |
| `u_qctx.u_sqpipe.u_cfg_ram` | 33 x 97: flops | 65 x 98: 2 fakeregfile_64x64, 1 word in flops | 513 x 101: 16 fakeregfile_64x64, 1 word in flops |
| `u_qctx.u_sqpipe.u_ptr_ram` | 33 x 65: flops | 65 x 65: 2 fakeregfile_64x64, 1 word in flops | 513 x 65: 16 fakeregfile_64x64, 1 word in flops |
| `u_qctx.u_cqpipe.u_cfg_ram` | 33 x 90: flops | 65 x 91: 2 fakeregfile_64x64, 1 word in flops | 513 x 94: 16 fakeregfile_64x64, 1 word in flops |
| `u_qctx.u_cqpipe.u_ptr_ram` | 33 x 57: flops | 65 x 58: flops | 513 x 61: 8 fakeregfile_64x64, 1 word in flops |
| `u_qctx.u_sqpipe.g_walk.u_walk.u_walk_ram`, and the same in `u_cqpipe` | not built | 65 x 229: 4 fakeregfile_64x64 each, 1 word in flops | 513 x 229: 32 fakeregfile_64x64 each, 1 word in flops |
| `u_trk.u_free.u_io_free.u_ram` | 496 x 13: 7 fakeregfile_64x64, 48 words in flops | 2,032 x 15: 32 fakeregfile_64x64 | same |
| `u_trk.u_index.u_ram` (4 lanes) | 256 x 128: 16 fakeregfile_64x64 | 1,024 x 140: 64 fakeregfile_64x64 | 1,024 x 152: 64 fakeregfile_64x64 |
| `u_trk.u_rec_ram` | 512 x 168: 24 fakeregfile_64x64 | 2,048 x 170: 96 fakeregfile_64x64 | 2,048 x 176: 96 fakeregfile_64x64 |
| `u_trk.u_state_ram` | 512 x 132: 24 fakeregfile_64x64 | 2,048 x 132: 96 fakeregfile_64x64 | same |
| `u_beif.u_apb.u_mbx_ram` | 8 x 525: flops | 8 x 527: flops | same |

Every other wrapper instance holds 4,096 bits or fewer and stays in flops. The count of each macro, from the netlists of `make synth`:

| Macro | Boot | Enterprise, 64 queue pairs | Enterprise, 512 queue pairs |
|---|---|---|---|
| fakeram7_256x32 | 64 | 96 | 96 |
| fakeram7_128x64 | 0 | 0 | 8 |
| fakeram7_64x28 | 5 | 5 | 0 |
| fakeregfile_64x64 | 116 | 459 | 589 |
| fakeregfile_32x46 | 0 | 6 | 6 |
| Total | 185 | 566 | 699 |
| Macro area, without halos | 50,064 um2 | 142,202 um2 | 175,083 um2 |

The platform also has a fakeregfile_128x64, which the plan leaves out. Most of its M4 signal pins lie closer to its own M4 power straps than the 0.072 um that M4 spacing asks, and the router could not clear the violations there (see the layout section). Every 128 words of a two-port array are therefore two stacked fakeregfile_64x64, which take 468.2 um2 where one fakeregfile_128x64 took 280.9 um2, so a two-port array on macros takes 67% more macro area than before. The macro area of the builds grew from 41,684 um2 to 50,064 um2 (boot), from 101,753 um2 to 142,202 um2 (enterprise at 64 queue pairs) and from 121,151 um2 to 175,083 um2 (enterprise at 512 queue pairs), without halos. In the boot build the next-pointer table of the completion wait list (`u_cpl.u_wait.u_next_ram`, 512 x 9) went to flops, because four stacked fakeregfile_64x64 would take more area, which with the 48 words of the free tag list past its last macro row adds about 5,000 registers. An array deeper than 512 words is never built whole in flops (`FlopMaxWords`), even where flops would take less area. Its write enables and read mux take about four cells a bit, and the two 2,048-word tables of the completion wait list in flops took the enterprise build at 64 queue pairs from 389,217 to 541,135 cells in a first synthesis run. The synthesis area of the boot build, macros included, went from 90,055 um2 to 101,538 um2.

## Measured results

The targets are the requirements' figures.

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Idle tail doorbell to first fetch AR | 20 cycles | 15 cycles, both builds | `make test` (`top_latency_*`) |
| Idle FTL COMPLETE to CQ entry AW | 24 cycles | 12 cycles, both builds | `make test` (`top_latency_*`) |
| 4 KiB random reads, 64 queues at depth 64, 533-cycle reads, 20,000 commands | 170 cycles per command | 129.0 cycles per command, enterprise | `make test-release` (`top_perf_rand_read_full_enterprise`) |
| 128 KiB sequential writes from PRP lists | 90% host read port use | 99.4%, enterprise | `make test` (`top_perf_seq_write_enterprise`) |
| Weighted round robin shares (HPW 3, MPW 1, LPW 0) | within 3% | 0.579, 0.282, 0.139 against 0.571, 0.286, 0.143 | `make test` (`top_wrr_enterprise`) |
| Weighted round robin shares, three weight settings up to 255/63/7 and AB 0, 2, 7 | within 3% | largest difference 0.008 (0.776, 0.192, 0.032 against 0.780, 0.195, 0.024, weights 255/63/7 with AB 7) | `make test` (`top_wrr_classes_enterprise`) |
| Line and branch coverage of `rtl/`, both builds | 90% each | 99.0% of lines (5,280 of 5,331), 97.3% of branch arms (2,343 of 2,407), 87 of 91 covergroup bins hit and 4 waived, 132 runs passed, in 2,527 s on five cores in the last CI run that held it, on the RTL before the latest changes (not run again, see `doc/verification.rst`) | `make coverage` |
| CI wall time on two cores | half an hour | 2,580 s on two cores (`taskset -c 0,1`) of a machine with other jobs on its other cores, 307 passed and 0 failed, 5,055 s of processor time, so about 2,530 s on two idle cores (missed, see the CI run time below) | `.ci/run` |
| Setup slack at 533 MHz, slow corner, before layout | 0 ps or more, with 100 ps aimed at | boot -64 ps, enterprise at 64 queue pairs -78 ps, enterprise at 512 queue pairs -87 ps (missed) | `make synth` |
| Layout of the boot build and the enterprise build at 64 queue pairs | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | met by both, on the RTL before the latest changes (see the layout results) | `make pnr` |

`make synth` synthesizes on the memory macros, with the slow-corner regular-threshold cells and the macros' own Liberty timing. The figures below are from one run of all three builds on the final RTL, two cores each. The macros count as cells, and their Liberty area is included.

| Build | Cells | Registers | Area (um2) | Macros | Worst setup slack | Worst path |
|---|---|---|---|---|---|---|
| Boot | 357,518 | 89,946 | 101,453 | 185 | -64 ps | forward count of SQ pipe stage B to the owed give-back of stage C (`u_qctx.u_sqpipe.c_owed_back_q`), then the firmware event FIFO level of `u_beif.u_apb` (-28 ps) and the stage C availability cap (-19 ps) |
| Enterprise, 64 queue pairs | 393,171 | 97,205 | 197,448 | 566 | -78 ps | SQ pointer RAM read through stage B to the head overrun and availability cap of stage C (`u_qctx.u_sqpipe.c_head_over_q`, `c_avail8_q`), then `u_cpl.page_parked_q` (-11 ps) and the arbiter's pick (-7 ps) |
| Enterprise, 512 queue pairs | 461,203 | 104,090 | 238,709 | 699 | -87 ps | read pool slot select of the data mover (`u_dma.u_rd.b_id_q` to `pool_slot_q`), then the SQ configuration RAM bypass into stage C (`u_qctx.u_sqpipe.c_view_q`, -66 ps) |

Slacks are before layout, with ideal clocks, wires estimated by fan-out and the buffer trees to macro pins estimated as `tools/README.rst` says. The same paths moved by up to about 170 ps between runs during this work. In the runs before the memory macros were mapped, with the RAM wrappers as black boxes, the three builds met 533 MHz by 23, 53 and 7 ps.

### CI run time

CI must end within an hour on a machine of two cores. `.ci/run` runs its targets one after another, each on every core. Each target has many more entries than cores and starts its longest first, so only its last entry leaves a core idle.

We measured the final run in a clean clone with an empty `HOME`, pinned to two cores (`taskset -c 0,1 bash .ci/run`, so `nproc` gives 2). Layout, equivalence and synthesis jobs ran on the machine's other cores at the same time. The processor time of each target, summed over its whole process tree, depends little on that load, and half of it is our estimate of its wall time on two idle cores.

| Target | Entries | Processor time | Wall time, two cores | Estimate, two idle cores |
|---|---|---|---|---|
| lint and elaboration | 9 | 78 s | 46 s | 39 s |
| `make test` | 180 tests | 2,066 s | 1,039 s | 1,033 s |
| `make mutants` | 61 mutant rows and equivalence proofs | 607 s | 336 s | 304 s |
| `make formal` | 49 proofs, 8 simulations | 2,304 s | 1,156 s | 1,152 s |
| `.ci/run` | 307 passed, 0 failed | 5,055 s | 2,580 s | 2,528 s |

That leaves about 18 minutes of the hour. The run before this schedule took 3,034 s on eight cores, most of it in `make coverage`. We removed this waste:

- Every test compiled its own image of the testbench, although the top-level rows share four file lists. The test runner now keeps the simulator's images in its build folder and reuses one for every run of the same file list, top and defines.
- The mutants ran one at a time. They now run `JOBS` at a time.
- `make formal` and `make mutants` had cores of their own beside the other targets. On two cores that left cores idle whenever one target ended before the others, so each target now takes all cores in turn.

What CI does not run, all of it in `make release`:

- `make coverage`. Its Verilator builds of the two top levels take about 500 s each at `-O0`, and its top-level runs take up to 15 times as long as in the simulator, so it alone would not end within the hour on two cores. It runs on every release commit.
- The tracker's `bmc` and `bmc_inv` (116 s and 97 s of processor time in an earlier run). They check to 18 and 12 cycles what the five induction groups of the tracker prove without a bound in CI.
- The completion engine's `prove_tags` and `prove_write` (479 s and 387 s), which prove its groups 6 and 7, and its `cover_deep` (276 s). CI proves groups 8 to 10 on invariants of groups 6 and 7 that only these release runs prove.
- The PRP-list CQ pipe's `list_prove_b_model` and `list_prove_c` (about 400 s and 270 s of wall time on a loaded machine).
- The 14 contiguous CQ pipe groups of the enterprise build (`ent_prove_*` but `ent_prove_progress`). The PRP-list harness builds the same enterprise pipe with contiguous CQs beside list CQs and keeps every contiguous property, so CI proves those properties there. `ent_prove_progress` stays in CI, because the list harness leaves out the pick's progress bound.
- `top_qlist_wrap_enterprise`, two wraps of 65,536-entry PRP-list queues at 4 KiB and 64 KiB pages (about 120 s).
- `top_perf_rand_read_full_enterprise`, the random read measurement over 20,000 commands (132 s). CI runs the same test on 3,000 commands (`top_perf_rand_read_enterprise`), which checks the same limit of 170 cycles per command.
- `top_perf_seq_write_enterprise_macro` (35 s), which repeats the sequential write measurement on the memory macro models. The other top-level rows on the macro models stay in CI.

On the final RTL `make formal-release` passed every proof and simulation (78 passed, 0 failed, on five cores) and `make test-release` its three tests (3 passed, 0 failed, with 129.0 cycles per command over 20,000 random reads). `make coverage`, the third part of `make release`, was not run on the final RTL. It last ran on the RTL before the latest changes.

## Layout

The boot build and the enterprise build at 64 queue pairs are placed and routed whole on ASAP7 by the OpenROAD flow scripts, from the synthesis netlist of `make synth`. The full enterprise build at 512 queue pairs is taken through global routing alone, with the same config (`make pnr-grt-enterprise`). One config (`syn/pnr/config.mk`, the design chosen by `PNR_DESIGN`) and the SDC of synthesis (`syn/hn_top.sdc`) serve both. The flow times the slow (WC) and the fast (BC) corner, and the memory macros, which have a typical model only, are read at both. `make pnr` runs these steps for each design and prints a PASS or FAIL line for each, then `N passed, N failed`:

| Step | What passes |
|---|---|
| synth | synthesis, writing the netlist flat for the layout (`hn_top.v`) and with the units as modules (`hn_top_units.v`) for the equivalence checks |
| layout | the flow reaches GDS |
| report | `syn/pnr/report.py` reads the flow's reports: every net routed, no router DRC violation, no negative setup or hold slack at WC and BC. It also prints the worst slacks of each corner after the clock tree and after global routing |
| equiv | the equivalence checker proves every unit and the top level of `hn_top_units.v` equal to their RTL, and `hn_top.v` and the routed netlist equal to `hn_top_units.v` (`make pnr-equiv-NAME`) |
| gate_smoke | the routed netlist with the platform's cell models and the macro models passes the top-level `smoke` test |
| gate_xcheck | started from X, the routed netlist leaves reset with every valid, ready and `fw_irq_o` known (`dv/gate/tb_hn_xcheck.sv`) |

`make pnr` runs outside CI, one layout at a time on four cores (`PNR_NUM_CORES`). `make pnr-resume-NAME` goes on from the last finished flow step.

We changed these flow settings from their defaults:

- `CORE_UTILIZATION` 50 with aspect ratio 1, `PLACE_DENSITY` 0.60, `MACRO_PLACE_HALO` 2 2, and `GDS_ALLOW_EMPTY` for the macros, which have no GDS.
- Recovery and removal checks are off in the floorplan and global placement steps (`syn/pnr/data_pins_only.tcl`), because the reset net stays unbuffered until repair_design after global placement.
- The port delays are given against a virtual clock, `clk_io`, with separate minimum and maximum values on every port. Before the clock tree is built, `syn/pnr/ports_on_tree.tcl` moves them onto `clk`, measured from the clock pin of the register nearest the middle of the core (`-reference_pin`). Each corner then launches and captures the ports with its own insertion delay, early and late. A virtual clock can hold one latency for both corners only, and in the first layout the gap between them (282 ps at BC against 577 ps at WC) was lost at every port. With the delays on `clk` at its root, the first layout had read the whole insertion delay as a hold miss at the inputs.
- Setup checks have 50 ps of clock uncertainty (40 ps of jitter and 10 ps for the clock wires, which are estimated until routing). Hold checks have 10 ps, because launch and capture share one edge, so the jitter does not count. With 50 ps on hold as well, the first layout inserted 74,156 hold buffers at the clock tree step.

### Equivalence

The whole design is too large for the equivalence checker. It cannot read the inner stages that synthesis writes for a design of this size, so it has no guide to the registers that synthesis merged or removed, and the first check of the whole boot netlist gave no answer in 3,600 s, with 4,469 registers of the RTL paired with none of the netlist. We therefore prove the netlists in parts:

- Each unit (the 14 of the boot build, and `hn_cmb` as well in the enterprise build) is kept as a module by synthesis, so it is built from its own RTL and no logic crosses its ports. Its module in `hn_top_units.v`, the synthesis netlist written with the units as modules, is proved equal to the RTL of that unit alone (`make pnr-equiv_units-NAME`).
- The logic of `hn_top` itself, the reset synchronizer and the glue between the units, is proved with every unit a black box on both sides (the same target).
- The flat synthesis netlist that the layout reads (`make pnr-equiv_synth-NAME`) and the routed netlist (`make pnr-equiv_layout-NAME`) are proved equal to `hn_top_units.v` gate by gate, with every register paired with the one of its name. Layout adds buffers, resized cells, hold buffers, the clock tree, tie cells and taps, and keeps the instance names of the registers.
- `hn_fetch` gave no answer this way (1,500 s in the boot build). It is proved in two steps instead, through a second build of the unit alone that keeps the registers of its module in `hn_top_units.v`: that build against the RTL, then the module against that build.

The unit proofs start after four clocks of reset, and the memory macros are compared at their pins. Where the RTL leaves a value open (a read past the end of a table whose depth is not a power of two), the netlist may hold any value there. Only a proof that ends with an answer counts as passed, and `make pnr-equiv-NAME` fails if any part does. How the checker is run is described in `tools/README.rst`.

The first step of `hn_fetch` is the exception. It must find the build alone equal to the RTL whatever the RTL leaves open, because the module and the build alone may settle an open value in two different ways, each allowed, and the second step would then report a difference between two correct netlists. An earlier difference of the boot build was of this kind. A pick of an SQ number that the boot build does not have read the CQ binding table past its end, and the two builds gave different values there. Replayed in the simulator, no output bit that both the RTL and the module gave differed, and the module's unknown bits came from that read and from ROB words never written (`tools/README.rst` has the case). The RTL now reads a defined word there. `make pnr-equiv_replay-NAME` replays the trace of a difference of `hn_fetch` on its RTL and its module side by side (`dv/gate/tb_hn_fetch_replay.sv`).

### Layout results

The boot build meets every pass criterion of the layout: every net is routed, the router reports no DRC violation, setup and hold slack after routing are positive at WC and BC, and the flow writes a GDS. So does the enterprise build at 64 queue pairs, placed and routed whole. Both layouts are of the RTL before the latest changes (the tracker's hold of tag frees, the interrupt sweep share, the waits of Delete I/O SQ and CQ for list reads and the 4 KiB cap of SQ fetch batches), on the RAM plan without fakeregfile_128x64 (see the memories). The final RTL was synthesized (see the measured results) but not laid out. They ran one after the other on four cores of a machine shared with other jobs (a load of about 25 on eight cores). No run on two cores was made.

| Figure | Target | Boot | Enterprise, 64 queue pairs | Make target |
|---|---|---|---|---|
| Cells in the synthesis netlist | | 357,028 (89,977 registers), 185 macros | 393,136 (97,199 registers), 566 macros | `make pnr-synth-NAME` |
| Worst setup slack of the synthesis netlist, before layout | | -5 ps | -188 ps | `make pnr-synth-NAME` |
| Die | | 454.2 x 454.2 um | 635.4 x 635.4 um | `make pnr-layout-NAME` |
| Clock tree latency and skew, as the clock tree step reports them | | 471 to 496 ps, 24.5 ps | 561 to 620 ps, 58.5 ps | `make pnr-layout-NAME` |
| Hold buffers at the clock tree step and after global routing | | 1,784 and 2,110 | 4,623 and 4,575 | `make pnr-layout-NAME` |
| Worst setup / hold slack after the clock tree step | 0 ps or more | WC 243.0 / 24.0 ps, BC 811.1 / 1.2 ps | WC 182.6 / 24.5 ps, BC 748.4 / 3.7 ps | `make pnr-report-NAME` |
| Worst setup / hold slack after global routing | 0 ps or more | WC 303.0 / 21.7 ps, BC 817.8 / 8.3 ps | WC 230.7 / 40.1 ps, BC 749.8 / 13.7 ps | `make pnr-report-NAME` |
| Global routing overflow after repair | | 212 tracks on 210 edges, all with free tracks | 702 tracks on 690 edges, all with free tracks | `make pnr-layout-NAME` |
| Router DRC violations | 0 | 27,112 after the first pass, 0 after the sixth | 36,972 after the first pass, 0 after the eighth | `make pnr-report-NAME` |
| Unrouted nets | 0 | 0 | 0 | `make pnr-report-NAME` |
| Worst setup / hold slack after routing, on extracted parasitics | 0 ps or more | WC 344.0 / 33.8 ps, BC 819.4 / 11.1 ps, no failing endpoint | WC 238.1 / 14.9 ps, BC 757.6 / 8.6 ps, no failing endpoint | `make pnr-report-NAME` |
| Cells after routing, without fill and taps | | 392,456 and 185 macros | 487,838 and 566 macros | `make pnr-report-NAME` |
| GDS | written | written | written | `make pnr-layout-NAME` |
| Layout run time on four cores, and its peak memory | | 3,387 s (detailed routing 416 s), 5.2 GB | 2,653 s (detailed routing 151 s), 6.7 GB | `make pnr-layout-NAME` |
| Equivalence of the synthesis netlist with the RTL, unit by unit | proved | 13 of 14 units and the top level proved (4 to 186 s each); `hn_fetch` not proved, no answer in 1,564 s (see the known issues) | 14 of 15 units and the top level proved (5 to 55 s each); `hn_fetch` not proved, no answer in 1,255 s | `make pnr-equiv_units-NAME` |
| Equivalence of the flat synthesis netlist with the netlist of units | proved | proved register by register in 13 s | proved register by register in 21 s | `make pnr-equiv_synth-NAME` |
| Equivalence of the routed netlist with the netlist of units | proved | proved register by register in 25 s | proved register by register in 31 s | `make pnr-equiv_layout-NAME` |
| Top-level `smoke` test on the routed netlist | PASS | PASS (14 s) | PASS (21 s) | `make pnr-gate_smoke-NAME` |
| Control outputs known after reset from X, routed netlist | all 20 | all 20 known for 2,000 cycles (18 of 20 unknown before reset) | all 20 known for 2,000 cycles (18 of 20 unknown before reset) | `make pnr-gate_xcheck-NAME` |

On the synthesis netlist of the boot build the `smoke` test passed in 41 s and all 20 control outputs were known for 2,000 cycles after reset (18 of 20 unknown before it), with `PNR_GATE_NETLIST` set to that netlist.

The full enterprise build at 512 queue pairs (459,915 cells with 104,084 registers and 699 macros, -75 ps before layout) was taken once through global routing with the same config (`make pnr-grt-enterprise`, 1,254 s on four cores). The die is 698.5 x 698.5 um. After the clock tree step the worst setup / hold slack is WC 158.4 / 12.9 ps and BC 757.3 / 0.2 ps, with a clock tree latency of 562 to 857 ps (295 ps of skew). Global routing then stops with congestion, leaving 33,163 tracks of overflow on 20,730 edges, 735 of them short of tracks. Run again from the clock tree with `-allow_congestion` added to `GLOBAL_ROUTE_ARGS` (619 s), so that the flow times the congested routes, it gives WC -25.0 / 28.4 ps and BC 559.4 / -2.6 ps after its repair, with 5,271 hold buffers. This build is therefore not routable with the config of the other two as it stands.

The slack before layout comes from the timing script of synthesis, with the estimates that `tools/README.rst` gives, and the layout repairs the paths it finds short.

#### Pin access at the register file macros

The earlier layouts ran on a RAM plan with fakeregfile_128x64 and stopped in detailed routing, the boot build with 4,659 violations at best after six passes and the enterprise build at 64 queue pairs with 29,842 when the router gave up after four. Most of them were M4 spacing violations at the pins of these macros. Wider channels between the macros, pin vias kept inside the pins and wires off the tracks left as many.

We found the cause on a trial block, built in the build folder only, with 30 macros of the five shapes the plan then used (6 fakeregfile_128x64, 5 fakeregfile_64x64, 6 fakeregfile_32x46, 8 fakeram7_256x32 and 5 fakeram7_64x28). Each array sits behind the project's own RAM wrappers, with every address, data and enable driven from registers, and each read word goes into registers that feed the write data of the next array and a folded output. With the config and SDC of the designs, the whole flow took about five minutes on two cores.

- On the old plan, detailed routing left 1,289 violations after the first pass and 210 after the ninth, when we stopped it. Every violation left was at a fakeregfile_128x64 signal pin less than 0.072 um from one of the macro's M4 straps. There was none at a pin farther from a strap, and none at any other macro.
- With fakeregfile_128x64 left out of the plan, so that 17 fakeregfile_64x64 took the place of the 6 and the 5, detailed routing was clean after the sixth pass.
- The fakeram7 macros had no violation in either run, although 47 of the 75 signal pins of fakeram7_256x32 and 36 of the 65 of fakeram7_64x28 lie as close to a strap. Their M4 obstruction covers the whole macro, pins and straps included, while that of fakeregfile_128x64 begins 0.1 um inside the pin edge and leaves the ends of the straps uncovered. With a copy of the fakeregfile_128x64 view whose M4 obstruction covered the whole macro, the old plan also routed clean after the sixth pass. The router does not check a wire at a pin against the shapes under the macro's own obstruction, so the fakeram7 pins fare better only because their views hide the straps. That copy served the diagnosis alone. The designs use the platform's views as they are, and whether the wires at the fakeram7 pins keep the spacing of the real macros cannot be checked without a layout of the macros.

Leaving fakeregfile_128x64 out of the plan was the first candidate we tried. It routed clean in the trial block and in both designs, so placing the macros in columns facing channels, a macro grid of the power network and other pin access settings were not tried.

## Known issues

Each line is a listed known issue or a part not built, with its reason.

- Timing misses 533 MHz before layout. `make synth` on the final RTL gives -64 ps (boot), -78 ps (enterprise at 64 queue pairs) and -87 ps (enterprise at 512 queue pairs), with the worst paths named under the measured results. The misses left are mostly in stages B and C of the SQ pipe, where the RAM word, the forward select and the pointer sums share one cycle, and in the read pool of the data mover in the full enterprise build. This is after three rounds of RTL fixes, so the miss is listed with these figures. The 100 ps margin that routing needs is not reached either. Both layouts nevertheless meet setup after routing with over 200 ps to spare, because layout repairs the paths that synthesis builds for area.
- The completion engine keeps at most one post of each CQ in the CQ pipe, and posts leave the ring in order, so a post waiting for the answer to an older post of its CQ also holds back posts of other CQs behind it. The sequential write run went from 99.6% to 99.5% of the read port and the random read run stayed at 129.0 cycles per command, and no other measured target moved.
- The synthesis tool's own estimate of the layout meets the clock in its final runs by a few picoseconds, and it spends the time it sees to spare on area, so it builds sums as ripple chains and shares logic behind forward selects. Paths it takes as near the limit come out of the timing script of `make synth` between about -190 ps and +60 ps, and the same path moved by up to 170 ps between runs as unrelated logic changed. Slack under 100 ps is not a safe margin.
- The memory macros' Liberty views have a typical corner only, so `make synth` times the macros at typical and the cells at the slow corner. Synthesis builds no buffer trees to macro pins, so nets into them are timed as buffered by layout with an estimated 40 ps a stage (`tools/README.rst`).
- Both layouts pass, but the chain from the RTL to the routed netlist is not closed for `hn_fetch` (see the next item), and the full enterprise build at 512 queue pairs is not laid out. On the netlists of these layouts the second step of the `hn_fetch` proof gave no answer in 1,564 s (boot) and 1,255 s (enterprise at 64 queue pairs). The 512 queue pair build, taken through global routing once, ends with 33,163 tracks of overflow, and on its congested routes misses setup at WC by 25.0 ps and hold at BC by 2.6 ps (see the layout results). Hardening its units as blocks of the flow, or macro columns facing routing channels, were not tried. The layouts are of the RTL before the latest changes, so the final RTL is not laid out and no release is named.
- `hn_fetch` is not proved equal to its RTL on the netlists of the present layouts. The second step of its proof, the module of `hn_top_units.v` against the build of the unit alone, gave no answer in 1,564 s (boot) and 1,255 s (enterprise at 64 queue pairs). On the netlists of the RTL before the RAM plan without fakeregfile_128x64, the boot build was proved in both steps (84 s and 1,220 s), and the second step of the enterprise build at 64 queue pairs used up its search time after 2,564 s without finding a difference. The difference that the checker had once found in the boot build was a fault of the check (see Equivalence above).
- The layout runs took 56 minutes (boot) and 44 minutes (enterprise at 64 queue pairs) on four cores. No run on two cores was made, so whether a layout ends within a session on such a machine is not known.
- The fakeram7 views cover their pins and their M4 power straps with one M4 obstruction, so the router does not check the wires at those pins against the straps, although 47 of the 75 signal pins of fakeram7_256x32 lie 0.024 to 0.054 um from one. Whether these connections keep the spacing of the real macros cannot be checked without a layout of the macros.
- On the macros, a write taken by a two-port wrapper in the cycle before `rst_ni` falls is lost with the pending-write register, while the flop array keeps it. No test writes a RAM in that cycle and reads the word after reset without writing it again.
- Delete I/O CQ of a PRP-list CQ waits while a read of the CQ's list is unanswered, so a host that never answers that read holds back the Delete and every later command of the queue management engine, as it already held back the flush-all of a controller reset. `top_list_cq_delete_enterprise` checks that the Delete completes only after that read is answered.
- The PRP-list CQ pipe proof (`list_prove_*`) replaces the page walker by a host model that holds up to 8 list reads and answers them in any order, so the walker's AXI slots and FIFOs are not in it, and it leaves out the pick's progress bound, because a full walker holds other ops until the host answers. In both CQ pipe harnesses the entry size, vector and interrupt fields of the responses and the bad doorbell event are not checked. The contiguous CQ pipe testbench runs in the boot build only. The completion engine's page park and wake are not proved.
- The tracker proof takes one rule of its environment, that a controller reset clears the tables only once every `be_done` has been taken (step 4 of the controller reset). Under it every tracker property, progress included, is proved without a bound in five induction groups, among them that a tag is freed only once every `be_done` of it has been taken, a stale one included. The progress bound of 3 cycles leaves out the cycles of a controller reset and of the initializer pass after it, for which the specification gives no bound (see `doc/formal.rst`).
- A queued `be_done` that holds no data count (of a stale, rejected or aborted DATA request) holds back every tag free until the FTL takes it, not only the free of its own tag, so an FTL that holds `be_done` stops the return of tags.
- An FTL that holds back `be_done` holds the controller reset before its table clear (step 4 in `doc/interface.rst`). The tracker keeps its queued `be_done` results across the clear and matches them by their 4-bit generation alone, so a result left over from before the reset could count down the DATA of a later command of its tag once the generation came round again. The flush-all therefore waits for the tracker's results and the clear also waits for those of the backend interface. `unit_rst` checks both waits. At the top level `top_be_done_reset_boot` and `top_be_done_reset_enterprise` hold a `be_done` for 4,000 cycles after the clearing write and check that CSTS.RDY stays 1 and the PBA is not cleared until it is taken.
- The completion engine is proved against the CQ pipe's contract by k-induction in six groups (`prove_ring`, `prove_tags`, `prove_write`, `prove_older`, `prove_order`, `prove_sqhd`), `post_order_a` and `entry_sqhd_a` included, with CQ sizes fixed at 2 to 4 entries and entry fields narrowed. `entry_sqhd_a` counts the moves of the SQ head since the request was taken, because the modular comparison it made before fails once an SQ has moved a full lap while a completion waits. That every parked completion is woken and posted, and the engine's progress bound of 48 cycles, are checked in simulation only, and the enterprise build of the engine (PRP-list CQs, page wake-ups and the page-parked count) is not proved. `prove_tags` and `prove_write` are marked `release` in `formal/run.sh` because they take several minutes of CPU time each, so a CI run proves the three new groups on invariants of groups 6 and 7 that only a release run proves.
- A shutdown message waits for every open SQ read to be answered, so a host that never answers an SQ fetch holds back `CtlShutdown` and `CtlShutdownAbrupt`, as it already held back the flush-all of a controller reset.
- `hn_mport` has the lowest coverage of the units in the last full `make coverage` (88.2% of lines, 80.0% of branch arms). The lines never counted are the nine case arms of the two ID ownership functions (`ar_client_owns`, `aw_client_owns`, lines 108 to 113 and 119 to 121 of `rtl/mport/hn_mport.sv`). These functions are called only from loops over the clients and from assertions, so every call has a constant client, and `top_mport_stress_*` routes R and B beats of every client, with stalls on each channel, youngest-first answers and error answers per client, without raising the count. We take this as the way the coverage tool counts functions inlined with constant arguments, which was not confirmed, so no exclusion is written. No full coverage run has been made with the new tests (see `doc/verification.rst`).
- Delete I/O SQ of a PRP-list SQ waits while a page walk read of the SQ is open, so a host that never answers that read holds back the Delete and every later command of the queue management engine, as it already held back the flush-all of a controller reset.
- After an AXI error on an SQ fetch the entries are dropped without giving back their SQ consume and CQ slot. The error is fatal and the controller reset clears both.
- The controller never ends an Abort's target that was fetched and not yet taken by the FTL with Command Abort Requested. It lets the command reach the FTL without `CtlAbort`, the other outcome the specification allows, so `top_abort_states_*` and `top_abort_dispatch_*` see only that one.
- The flush-all of a controller reset now waits for every host request already issued to be answered, so a host that never answers stalls the reset before the flush-all rather than after it.
- The SQ sleep keeps a sleep bit and the bound CQ number of every SQ in flops, so the arbiter of the full enterprise build grew from about 22,000 to about 52,000 cells. A wake list in RAM, walked one entry a cycle, would be smaller and is not built.
- CI misses the half hour it aims at. The final `.ci/run`, pinned to two cores, took 2,580 s and 5,055 s of processor time, so about 42 minutes on two idle cores. To end within the hour on two cores, `make coverage`, nine proofs and three long tests run in `make release` only (see the CI run time). The proof limits are wall-clock limits, so a heavily loaded machine can stop a proof that passes on an idle one, as it stopped `cover_deep` once.
- Of the 68 mutants of `make mutants`, m19 and m23 survive and are waived, which is the limit of two waivers. The other 66 are killed or proved equivalent. Reasons are in `dv/mutants/known.tsv` and the results in `doc/verification.rst`.
- The interrupt engine takes an entry only after three sweep ops in a row, so while entries wait it takes one in four clocks (133 million a second at 533 MHz). The completion engine can write a CQ entry every second clock, so a run of completions without data that comes faster than one in four clocks is held back here. Its write responses then wait in the manager port in front of those of the data mover. No test measures this rate, and the specification sets none.
