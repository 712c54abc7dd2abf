# Buttress-L2

Buttress-L2 is a 4 MB, 16-way, four-bank shared L2 cache for a quad-core cluster, with 4 SRAM and 12 STT-MRAM ways in every set. It keeps the cores' L1 data caches coherent with MESI and a non-inclusive snoop filter, and it is written in SystemVerilog.

```
   core 0..3: request, response, snoop, snoop response (128-bit data)        APB4
        |                                                                     |
   +------------+  credits, bank hash, crossbar,                         +---------+  registers,
   | bt_ingress |  ordered egress, stride prefetchers                    | bt_regs |  counters, irq
   +------------+                                                        +---------+
     |    |    |    |           +----------+  training events, decision updates
   +----+----+----+----+ <----> | bt_place |  four 256-entry slices
   | b0 | b1 | b2 | b3 |        +----------+
   +----+----+----+----+ <----> +----------+  clock gates, way pairs,
     |    |    |    |           |  bt_pwr  |  checkpoint and restore
   +------------+               +----------+  through the tag-shadow MRAM
   |   bt_axi   |  AXI4 master, 256-bit
   +------------+
```

Each bank (`bt_bank`) holds the P0-P5 pipeline (the SRAM data RAM is driven from P4 registers and its line is used in P5), its snoop-filter slice (`bt_snoopf`), MSHRs and eviction entries (`bt_mshr`), SRAM ways 0-3 with SECDED, MRAM ways 4-15 behind its MRAM controller (`bt_mramc`, write queue and DEC BCH), and its patrol scrub (`bt_ecc_scrub`). The atomic ALU (`bt_maint_atomic`) sits in every bank, and the maintenance sequencer (`bt_maint`) beside the banks. Each bank also runs its migration engine (`bt_migrate`), whose steps are passes of the bank pipeline.

The specification is `doc/interface.rst` (ports, protocol, registers), with `doc/architecture.rst` (microarchitecture), `doc/design_review.rst` (the review of the plan and what covers each case), `doc/protocol_models.rst` (the Murphi models) and `doc/verification.rst` (the verification plan). The C register header is `include/bt_l2_regs.h`.

## Features

These are built and run in `make test`:

- Four core port sets with valid/ready channels, the bank hash, per-core and per-bank credits, two request slots per core so that a request waiting for one bank's credit does not hold requests to other banks, and an egress that keeps each bank's per-core order of responses and snoops.
- A stride prefetcher per core (four streams, two strides ahead, within a 4 KB page) that fills the L2 only and never takes a credit a demand request needs. Each stream holds one waiting prefetch until it is sent or the stream's next prefetch displaces it, and a saturating confidence lets a stream survive one odd access. It is off after reset (`CTRL.prefetch_en`).
- Four banks with the P0-P5 pipeline (victim choice, the hit way and the filter victim registered at the end of P2, the SRAM data RAM driven from P4 registers, its line taken in P5), the set-conflict stall, SECDED on tag, state and snoop-filter entries, an initialization walk, frequency-plus-LRU replacement with way masks, and way state, replacement ages and snoop-filter rows in single-port RAMs interleaved by the low set bits, with P0 held on a port collision (counted in PERF[0]).
- MESI with a snoop filter of 8,192 entries and back-invalidation, every request flow of the specification, merged misses, replay with the release tracking that the review asked for, 8 MSHRs and 8 eviction entries per bank and the awaiting-write-response list.
- Placement by the static rule (reads fill MRAM, writes fill SRAM) or by the learned predictor (`bt_place`): 1,024 signature entries in four per-core slices behind a crossbar, windowed read and write counts, per-region energy sums, log-domain weights and a dead-block counter with bypass, following section 4 of "Energy optimization and evaluation of a hybrid cache based on reinforcement learning". The write-queue threshold and the way masks apply in both modes, and PRED_INDEX and PRED_DATA show any entry.
- The MRAM controller per bank: four sub-arrays, a 16-line write queue with merging and read forwarding, compare-before-write, write-verify with retries, retirement requests, a bound on how long a queued write waits behind reads, and a DEC BCH code over each 512-bit line with a one-cycle clean path.
- The power sequencer (`bt_pwr`): idle-bank clock gating, SRAM way-pair gating with drain, and cluster power-down that checkpoints the MRAM tags of every set with CRC-32 and the line BCH into a tag-shadow MRAM per bank and restores them after reset. The banks take quiesce, set/way steps and tag-row reads and writes from it.
- The AXI4 master (ARID per bank and MSHR, one AWID per bank, poison on WUSER) and the APB4 registers with the 16 event counters, the running energy estimate (counter 15, the E_* weights times every tag, SRAM and MRAM array access and every AXI line transfer), consistent 64-bit counter reads and four statistics counters.
- The maintenance sequencer (`bt_maint`): clean, clean-invalidate and invalidate by set/way, clean and clean-invalidate by address (the bank snoops the cores that hold the line), and flush all, walked in the four banks at once with up to eight operations in flight per bank, with `STATUS.maint_busy` and `INT_STATUS.maint_done`. A set/way step refused eight times makes new requests for its line wait behind it, so traffic on the line cannot hold it off for ever.
- Patrol scrub in every bank, with a read starting SCRUB_INTERVAL + 1 cycles after the previous one at the earliest: corrected lines are rewritten, an uncorrectable clean line is dropped and refetched on its next access, an uncorrectable dirty line is poisoned. A dirty back-invalidation answer that reaches a line while its scrub is in flight marks the scrub superseded, and a superseded scrub writes nothing. A clean line with uncorrectable data found while the refetch entry is busy waits for its own refetch. The banks' error reports are merged into the error log (ERR_ADDR, ERR_INFO, ERR_COUNT) and the ecc interrupts. The scrub interval counts on the ungated clock, and its expiry wakes a gated bank, so an idle bank behind its clock gate is scrubbed at the programmed rate. A report that finds a bank's four-entry report queue full is not logged, but it counts in ERR_COUNT and sets ERR_COUNT.lost.
- Migration in every bank (`bt_migrate`): MRAM write counts, swaps of hot MRAM lines with an SRAM line of the set, demotion of live SRAM victims into MRAM instead of eviction, two migration buffers, backoff above the write-queue threshold. A ReadShared that needs no snoop is answered from a migration buffer, counts as a read hit of the region the line left and trains the line's signature as that hit, and other requests for the lines, set/way and by-address maintenance of the set and pair drains wait for the migration. A bound assertion checks in every bank test that a line is in at most one way of its set or in a buffer.
- Error injection into every RAM model (SRAM data, tag, way-state and snoop-filter rows, MRAM lines), error reports with the syndrome and the way of the failing entry, and `INT_STATUS.ecc_fatal` for uncorrectable tag, way-state and filter entries.

## Directory layout

| Path | Contents |
| --- | --- |
| `rtl/` | Synthesizable RTL, one module per file, and the `.f` file lists (`rtl/bt_l2.f` is the whole design) |
| `rtl/pkg/`, `rtl/if/` | Shared package `bt_pkg` and the interfaces between units |
| `rtl/lib/` | RAM, clock-gate and MRAM macro wrappers with their bound checkers, and their synthesis views onto the ASAP7 macros (`rtl/lib/synth.f`) |
| `rtl/ingress/`, `rtl/bank/`, `rtl/mramc/`, `rtl/ecc/`, `rtl/axi/`, `rtl/regs/`, `rtl/place/`, `rtl/pwr/`, `rtl/maint/`, `rtl/migrate/`, `rtl/top/` | The units and the top level `bt_l2` |
| `include/` | C register header |
| `dv/models/` | Behavioral models of the SRAM and MRAM macros and the clock-gating cell, with their fault-injection controls |
| `dv/ref/`, `dv/top/` | Reference models (transactions and predictor), bus-functional models and top-level testbench |
| `dv/energy/` | Energy testbench: the placement traces in static and learned mode |
| `dv/bank/`, `dv/mramc/`, `dv/ecc/`, `dv/lib_tb/`, `dv/place/`, `dv/place_smoke/`, `dv/pwr/`, `dv/regs/`, `dv/ingress/`, `dv/maint/`, `dv/migrate/`, `dv/ramsyn/` | Unit testbenches (`dv/ramsyn` runs the RAM wrappers' synthesis views beside their models) |
| `dv/tests/cases/`, `dv/tests/fixtures/` | Test inputs written here (BCH vectors, placement traces), and test inputs taken from elsewhere (none) |
| `dv/tests.txt`, `dv/regress.txt`, `dv/known_issues.txt`, `dv/mutants.tsv`, `dv/coverage_waivers.txt` | CI test list, release regression list, known failing tests, mutant table, coverage exclusions |
| `dv/formal/` | SymbiYosys proofs: harnesses, `.sby` files, the proof list `proofs.tsv` and the deliberate faults `faults.tsv` |
| `dv/gate/` | Gate-level test of the synthesized netlist and the reset X check |
| `syn/` | Elaboration script, generated macro port views, lint waivers, the synthesis configuration and constraints (`syn/synth.mk`), and the layout flow (`syn/pnr.mk`, `syn/pnr/`) |
| `model/` | Murphi models of the protocol and of the bank pipeline |
| `scripts/` | Helpers called by the Makefile, the BCH table generator, the trace generator and the synthesis report |
| `doc/` | Specification, architecture, review table, protocol models, verification plan |

## Prerequisites

- Verilator 5.052, found first on `PATH` (we use `/usr/local/bin/verilator`), with `verilator_coverage` for `make coverage`
- slang
- Yosys with the `read_slang` frontend
- SymbiYosys (`sby`, `yosys-smtbmc`, `yosys-abc`) with the Yices, Boolector, Bitwuzla and Z3 solvers, for `make formal`
- Verible (`verible-verilog-format`), for `make format` only
- Python 3 and a C++ compiler with coroutine support, for the Verilator builds
- ccache, which `make test` and `make mutants` use when it is on `PATH` (Debian package `ccache`, installed by `.ci/run`)
- OpenROAD flow scripts in `$FLOW_HOME` with the ASAP7 platform, OpenROAD and OpenSTA, for `make synth`, `make pnr` and `make gate`, and Icarus Verilog for the reset X check of `make gate`
- rumur (Debian package `rumur`), for `make model` only
- galois from PyPI, only to regenerate the BCH tables and vectors (`python3 scripts/gen_bch.py`)

## Make targets

Every target builds under `build/<target>/`, prints a one-line summary and exits non-zero on any failure.

| Target | Action |
| --- | --- |
| `lint` | Verilator `--lint-only -Wall` and slang `-Weverything -Werror` on the shipped build, and the check that every row of `dv/mutants.tsv` still finds its text on its line |
| `elab` | Yosys reads the shipped build with `read_slang` and fails on a latch outside the clock-gating cell, a combinational loop, or an undriven or multiply driven net |
| `test` | Builds and runs every testbench in `dv/tests.txt`. With `COVERAGE=1` the builds carry line, branch and user coverage of the shipped RTL and every test writes its coverage file |
| `formal` | Runs the SymbiYosys proofs of `dv/formal/proofs.tsv`, two at a time, each under its time limit. A counterexample, an undecided induction, an error or a time-out fails. `PROOFS="name ..."` runs a subset |
| `mutants` | Applies each row of `dv/mutants.tsv` to a copy of the tree and runs its test or proof, which must catch it, or proves an `equivalent:` row with eqy, then prints the counts. `ROWS="M01 ..."` runs a subset |
| `ci` | `lint`, `elab`, `test` (on builds with coverage), `formal`, `coverage` and `mutants` |
| `coverage` | Merges the coverage files of the test run and reports line and branch coverage of the shipped RTL and every cover point (`scripts/coverage.py`). Within `make ci` it reuses the tests' coverage builds; alone it runs `make test COVERAGE=1` first |
| `regress` | Builds and runs the tests of `dv/regress.txt`, which run before each release and not in CI |
| `formal-faults` | Plants each deliberate test bug of `dv/formal/faults.tsv` in a copy of its unit and expects its proof to find it. Outside CI |
| `model` | Runs the Murphi models with rumur (about 14 minutes, outside CI) |
| `format` | Formats the SystemVerilog under `rtl/` and `dv/` in place |
| `format-check` | Fails if a file would change under `format` |
| `synth` | Synthesizes `bt_l2` at full size on ASAP7 with the OpenROAD flow scripts (`$FLOW_HOME`, `synth-flow`), then times the netlist (`synth-timing`): OpenSTA setup at the slow corner and hold at the fast corner as synthesized, then again after OpenROAD `repair_design`. `scripts/synth_report.py` prints both, cells and area by unit, the macro inputs with less than 300 ps of setup slack after `repair_design`, and the worst paths by unit, and fails on a negative setup slack at the slow corner after `repair_design`. Hold is reported and not judged, because synthesis does no hold repair. `SYNTH_TOP=<module>` with `SYNTH_PARAMS="name value ..."` runs a unit. Outside CI |
| `pnr` | Lays out one unit (`UNIT=<run>`) or every run of `syn/pnr/units.txt` with the OpenROAD flow scripts and prints the report line of each run (`scripts/pnr_report.py`). `pnr-checks UNIT=<run>` repeats the corner checks of a finished run. Outside CI |
| `gate` | Runs the reset X check on a small unit and on a copy of its netlist with a planted X (`gate-unit`), then synthesizes `bt_l2` at 16 sets per bank (`gate-netlist`), runs the reset X check on one bank of that netlist (`gate-bank`) and on the whole netlist in Icarus (`gate-x`) and `top_flows_small` in Verilator (`gate-test`) on the netlist. Outside CI |
| `equiv` | Proves with eqy that the mutant rows marked `equivalent:` in `dv/mutants.tsv` cannot change the unit's outputs (`scripts/equiv.py`, `ROWS=<id>` for one row). Outside CI |

The test command is `make ci`. `.ci/run` installs what the image lacks from Debian, checks the tools, runs `make -k ci` on all cores and prints the time of every target, the total and the CPU time of the run. Locally `JOBS` (default 4) sets the parallelism, `TESTS="name ..."` runs a subset and `CACHE=<folder>` names the compiler cache (default `build/ccache`).

Elaboration and synthesis read the RAM wrappers' synthesis views, which tile each array onto the ASAP7 fakeram and fakeregfile macros (the rule is in `doc/architecture.rst`, "Memories and macros"). The MRAM sub-arrays stand in as SRAM macros of their width. Every tile of a row of several macros takes its enables and addresses through a buffer cell of its own. Elaboration reads the macros, the clock-gating cell and that buffer as port views generated from their Liberty files (`syn/macro_blackboxes.sv`, by `syn/macro_views.py`).

## Measured results

| Figure | Target | Measured | Make target and test |
| --- | --- | --- | --- |
| Unloaded SRAM read hit, accept to first beat | 12 cycles | 10 cycles | `make test`, `top_latency` |
| Unloaded MRAM read hit, accept to first beat | 24 cycles | 24 cycles (the MRAM read leaves from a P4 register) | `make test`, `top_latency` |
| Bank share of the SRAM and MRAM hit, `req_valid` to `msg_valid` | 6 and 20 cycles (the budget of `doc/architecture.rst`) | 6 and 20 cycles | `make test`, `bank_latency` |
| MRAM controller unloaded read | 15 cycles | 15 cycles | `make test`, `tb_mramc` |
| Queued MRAM write under a continuous read stream to its sub-array | bound of 162 cycles per write ahead of it | 93 cycles (partial write), 62 (fill), 456 for four partial writes against 648 | `make test`, `tb_mramc` |
| Four cores streaming read hits, response channel busy per core | 90% | 100.0% on every core (80.0% data beats, the ceiling with one Evict per line) | `make test`, `top_bandwidth_hits` |
| The same with learned placement | 90% | 100.0% on every core, P0 held for the predictor event FIFO in 0.0% of bank cycles | `make test`, `top_bandwidth_hits_learned` |
| Four miss streams, R channel busy, 60-cycle memory | 80% | 81.9% | `make test`, `top_bandwidth_misses` |
| Four miss streams over dirty MRAM lines (review case B4), R channel busy, 60-cycle memory | 80% | 81.8%, with the W channel busy 81.7% writing back the victims | `make test`, `top_bandwidth_misses_dirty` |
| Four cores streaming read hits with an L1 that holds every line, data beats per core | 90% | 100.0% on every core | `make test`, `top_bandwidth_hits_data` |
| Read-modify-write streams over resident MRAM lines (review case B5) | reported only | 77.2% to 79.8% data beats per core | `make test`, `top_bandwidth_rmw` |
| Checkpoint, last SRAM write-back to accept, whole block at 1,024 sets per bank | 32,000 cycles | 8,585 cycles | `make test`, `top_power_measure` |
| Restore, end of reset to ready, whole block at 1,024 sets per bank | 8,000 cycles | 4,129 cycles | `make test`, `top_power_measure` |
| Checkpoint with one shadow word failing past the retry limit, power sequencer against a bank model | 32,000 cycles | 9,044 cycles | `make test`, `pwr_verify_fail` |
| Learned placement against the static rule, energy from the array and memory access counts, four traces at 64 sets per bank | 15% less energy, miss rate at most one point higher | 22.8% (read-heavy), 18.0% (write-heavy), 22.9% (mixed), 22.6% (streaming) less energy, miss rate 2.3 to 4.9 points lower, counter 15 equal to the weighted counts in every run | `make regress`, `energy_*` |
| Release regression, the 14 tests of `dv/regress.txt` | every test passes | 14 of 14 pass in 1,450 s on 4 jobs, partly beside an OpenSTA run of the full-size netlist (2,438 CPU s of runs, 3,207 of builds). The 16-set stress runs take 65 to 78 s each, the 1,024-set runs 411 to 440 s, and each makes 832 to 1,039 maintenance operations and 7,773 to 8,983 back-invalidations | `make regress` |
| Gated idle bank, patrol passes in 6,000 cycles | one per SCRUB_INTERVAL + 1 cycles | 40 at interval 150 (38 to 41 allowed) and 15 at interval 400 (13 to 16), bank clock running 740 and 160 of the 6,000 cycles | `make test`, `bank_scrub_gated` |
| Gated idle banks in the whole block, MRAM scrub reads in 20,012 cycles at SCRUB_INTERVAL 200 | 44 to 102 per bank | 50 in each of banks 1 to 3, bank clocks running 2,036 cycles | `make test`, `top_gate_scrub_small` |
| Prefetches with the block otherwise idle, two streams per core | every prefetch asked for is sent | 80 asked, 80 sent, 0 dropped; on serial streams 76 useful prefetches by the reference model and 76 read hits | `make test`, `top_prefetch` |
| Formal proofs | every proof passes | 13 of 13, all unbounded; 16 of 16 deliberate faults found in 108 s on this tree | `make formal`, `make formal-faults` |
| Self-checking tests from random initial state | every test passes | 251 of 251 pass, and `dv/known_issues.txt` is empty | `make test` |
| Mutants, 54 rows | every row killed, at most two waived | 53 killed (M14 by the proof `mshr_read_hazard`, M16 by `top_gate_wake_small`), M31 proved equivalent by eqy, none waived, in one run (see Mutants) | `make mutants` |
| Line and branch coverage of the shipped RTL, cover points | 90% each, every point hit | 96.6% of lines and 98.7% of branches, 136 of 136 points | `make coverage`, within `make ci` |
| Message model (two cores, two lines, one-entry snoop filter) | under 5 minutes | 566,535 states, 59 s, no error | `make model` |
| Pipeline model (one bank set, cycle by cycle, two requesters, migration) | under 5 minutes | 2,933,268 states, 148 s, no error | `make model` |
| Pipeline model variants (two write-queue entries; migration with scrub, one requester; back-invalidation; migration with back-invalidation, one requester) | under 5 minutes each | 612,491, 1,144,826, 2,072,912 and 568,628 states, 21 to 123 s, no error | `make model` |

The test, formal, coverage and mutant figures come from the `.ci/run` of commit 72b6662 on a clean clone with an empty HOME (CI time), which differs from the tree that lands only in this README. The latency and bandwidth rows kept their figures in that run. The synthesis and layout rows name their own trees.

The energy and release-regression figures come from `make regress` on a clean clone of 4fac71f, whose RTL and testbenches are those of the tree that lands. The four energy comparisons gave the same savings and miss-rate differences, to the tenth, and the stress runs the same maintenance and back-invalidation counts, as on the tree before the shorter read paths and the tile buffers. The `make model` rows come from a run on the current models (14 minutes).

### Synthesis

Unit synthesis is `make synth SYNTH_TOP=<module>` at full size (1,024 sets) on ASAP7 at 2,083 ps, setup at the slow corner and hold at the fast corner, before placement, with 30% of the period on every port. `repair_design` added no cells in any unit run. The slack after buffering equals the slack as synthesized, except for the setup slack of `bt_bank_replay` and the hold slack of `bt_bank_data` and `bt_bank_egress`, which OpenROAD reports lower with no cell added. The tree column is the commit each run was made on.

| Unit | Cells | Area (um2) | Worst setup slack | Worst hold slack | Tree |
| --- | --- | --- | --- | --- | --- |
| `bt_bank_pipe` (P1 to P5) | 208,496 | 168,852.3 | +13.2 ps, P5 SRAM check to the `sram_error` port | -14.6 ps, from the `p0` port | bf81f93 |
| `bt_bank_decision` (P3), before the P5 data stage | 72,075 | 8,334.8 | -1,215.4 ps | not reported | 495dc29 |
| `bt_bank_match` (P1, P2), before the P5 data stage | 10,400 | 1,325.6 | -183.7 ps | -12.2 ps | 495dc29 |
| `bt_bank_arrays`, before the P5 data stage | 57,932 | 146,644.4 | +52.0 ps | -23.6 ps | 495dc29 |
| `bt_bank_inq`, queue RAM | 39,788 | 6,131.9 | +342.4 ps | -41.1 ps | 97a0bee |
| `bt_bank_inq`, whole queue in flip-flops | 55,656 | 7,829.3 | +643.1 ps | not reported | 495dc29 |
| `bt_bank_replay`, request RAM read from the staying entries, tile buffers | 5,889 | 1,871.9 | +718.1 ps | -42.2 ps | 3a9a6a3 |
| `bt_bank_replay`, request RAM | 6,026 | 1,894.7 | -68.8 ps, +44.2 ps after `repair_design` (no cells added) | -42.2 ps | 172ea45 |
| `bt_bank_replay`, requests in flip-flops | 22,326 | 3,384.3 | not timed (`make synth-flow` only) | not timed | 97a0bee |
| `bt_bank_select` (P0) | 17,556 | 1,786.2 | -57.3 ps (buffered run not made) | not reported | 31c69b6 |
| `bt_bank_data` | 214,575 | 25,421.5 | +482.1 ps | -6.3 ps, -14.1 ps after `repair_design` | bf81f93 |
| `bt_bank_egress` | 113,940 | 12,797.1 | +512.9 ps | -4.4 ps, -9.3 ps after `repair_design` | bf81f93 |
| `bt_bank_reports` | 16,309 | 2,214.5 | +364.8 ps | +5.3 ps | bf81f93 |
| `bt_mramc` | 343,959 | 315,302.2 | +313.6 ps | +15.6 ps | 4771a0d |
| `bt_mramc`, queue lines and read slots in RAMs | 161,975 | 297,576.0 | +187.1 ps | -1.7 ps | a80f3b9 |
| `bt_mramc`, with the forward copy of the queue lines | 163,021 | 298,704.3 | +414.4 ps | +1.7 ps | bf81f93 |
| `bt_mramc`, parallel bypass compares, tile buffers | 164,146 | 298,930.3 | +171.7 ps (`rst_n` to `evt_read_o`, port to port) | +1.7 ps | 3a9a6a3 |
| `bt_pwr_shadow` | 158,372 | 44,990.9 | +803.5 ps | -2.0 ps | 4771a0d |
| `bt_pwr_shadow`, check bits in macros | 73,770 | 34,426.1 | not timed (`make synth-flow` only) | not timed | c6de24a |
| `bt_ingress` | 226,643 | 31,021.8 | +534.3 ps | +8.3 ps | 4771a0d, cells again on 97a0bee |
| `bt_axi` | 37,000 | 6,223.1 | +533.8 ps | -42.2 ps | 4771a0d |
| `bt_migrate` | 15,932 | 2,095.5 | +342.5 ps | +10.2 ps | 4771a0d |
| `bt_place` | 32,342 | 7,475.8 | +156.8 ps | -5.5 ps | 4771a0d |
| `bt_maint` | 1,114 | 140.8 | +1,020.8 ps | +16.6 ps | 4771a0d |
| `bt_regs` | not recorded | not recorded | +461.8 ps | not reported | an earlier tree, before this release |

Hold is before any hold repair. In the runs of 3a9a6a3, whose RTL of those units is that of the tree that lands, no macro input of either unit has less than 300 ps of setup slack, On 2defca4, before the tile buffers, the read enable of the queue-line RAMs had +841.8 ps on a path of 18 cells from a register, against +432.5 ps and 25 cells before the parallel compares (OpenSTA on the unit netlists). The `bt_mramc` row of a80f3b9 has one queue-line RAM, and the forward copy adds a second one of 14 cells and 989.0 um2, so the controller grew by 1,046 cells. `bt_bank_pipe` holds the P3 decision (with `bt_bank_decide`, `bt_bank_lookup` and `bt_bank_outcome`), `bt_bank_match`, `bt_bank_arrays`, the snoop filter, the migration engine, the placement table, `bt_bank_read_errors` and `bt_bank_stages`, and `bt_bank_data` holds `bt_mshr`, `bt_bank_refetch` and `bt_bank_egress`. The constraints clock `clk` alone, so the patrol-scrub registers of `bt_bank_reports`, which run on `clk_free`, are not timed in its run. `bt_pwr` and `bt_bank_activity` have no unit figure. `doc/architecture.rst` ("Where the cells go") multiplies the earlier figures out by instance and does not have the rows of bf81f93. The runs of bf81f93 took 6 to 19 minutes each for `make synth` whole (1 minute for `bt_bank_reports`), with at most 879 MB in Yosys and 1,479 MB in OpenROAD.

The stage boundaries inside `bt_bank_pipe` are registers, so its register-to-register paths are timed against the whole period. Most of its ports are registers on one side as well. The stage outputs `p1` to `p5`, the P4 decision outputs (`q_*`, `mram_read`, `mram_read_tag`, `mram_read_way`) and the P4 error and scrub results leave from registers, and `cfg`, `over_threshold`, `pair_off`, `mshr`, the eviction and await tables and `replay_older` come from registers in `bt_regs`, `bt_mramc`, `bt_pwr`, `bt_mshr` and `bt_bank_replay`. Three groups are port paths with logic on both sides in the bank. `p0` is built by P0 selection without a register. The P5 results `sram_line`, `sram_corrected`, `sram_uncorrectable` and `sram_error` leave the SECDED decode of the SRAM line unregistered and are used in `bt_bank_data` and `bt_bank_reports`. The free counts and next indices of the egress streams and eviction entries are derived in `bt_bank_data` from P4 registers and used in P3.

The full-size `make synth` of `bt_l2` ran on commit 78afa8f, whose RTL and constraints are those of the tree that lands but for one comment of `bt_mram_sram`. `syn/constraints.sdc` cuts the reset only where it ends at a register data pin, so the paths from `rst_n` to `l2_ready`, the core, APB and AXI readies, `m_axi_arvalid` and the bank clock-gate enables are timed. The flow took 1 hour 47 minutes with 10.1 GB at most, beside a `.ci/run` and layout and test builds, and gave 3,017,011 cells and 2,176,341 um2, macros and the 20,712 tile buffers included (each macro counted as one cell). Setup at the slow corner is met as synthesized and after `repair_design`, which added no cells: the worst slack is +127.5 ps, from `rst_n` through four cells to `m_axi_bready`, `m_axi_rready` and `pready`, with 30% of the period outside the block on each side. Inside the banks the worst path has +275.2 ps, from the P2 tag stage register of `bt_bank_arrays` to the step-busy register of `bt_bank_match`. No input of any of the 3,748 macros has less than 300 ps of setup slack (228,568 pins). In bank 0 (OpenSTA on the same netlist at the slow corner, as synthesized) the read enable of the MRAM controller's queue-line RAM has +889.9 ps and its address +894.6 ps, the forward copy's read enable +1,212.9 ps, and the replay buffer's request RAM +585.4 ps at its read enable and +529.8 ps at its address, both on paths from an MSHR entry register. The input queue RAM (+647.1 ps at its address) and the tag RAMs (+613.2 ps) follow. The worst hold slack at the fast corner is -42.2 ps (total -32.2 ns) before any hold repair, from the AXI read data port to the first-beat macro of `bt_axi`, which takes the port's minimum input delay of 0 ps. OpenSTA took 4.2 minutes and 9.3 GB for each corner, and the buffered run 19.9 minutes and 18.3 GB. These figures come from synthesis and carry no wire load, so they are not a layout result. The same flow and summary on the tree before the shorter read paths and the tile buffers (1eac204) give -275.6 ps as synthesized and -159.3 ps after `repair_design` at 100 endpoints (the queue-line read enables, then the replay request RAM at -14.2 ps), and `make synth` fails there. The full-size statistics give the bank as a whole (601,035 cells per bank) and its parts come from the unit runs above.

The full-size runs use the flow's hierarchical synthesis (`SYNTH_HIERARCHICAL=1`, modules above 2,000 NAND2 equivalents kept, `syn/config.mk`), and the four banks share one mapped body (`syn/share_bank.tcl`). ABC's area script is not used.

### Formal proofs

`make formal` runs thirteen SymbiYosys proofs on the units where the properties live, each under the time limit of its row of `dv/formal/proofs.tsv`. Each property is written as a one-expression assertion in a harness under `dv/formal`, and the same properties run as concurrent SVA in the units' bound checkers in every bank and top-level test.

| Proof | Unit | Property | Method |
| --- | --- | --- | --- |
| `bank_egress_order` | `bt_bank_egress` | each bank keeps the per-core order of its responses and snoops | k-induction, k = 3 |
| `ingress_egress_order` | `bt_ingress_egress` | a core's response and snoop channels keep each bank's order | k-induction, k = 3 |
| `mshr_entries` | `bt_mshr` | an MSHR is valid exactly from its allocation to its free | pdr |
| `mshr_evictions` | `bt_mshr` | eviction and awaiting-write entries are neither lost nor duplicated, a watched eviction is written and answered once | k-induction, k = 3 |
| `mshr_read_hazard` | `bt_mshr`, both halves at full size | the read hazard is set exactly when a valid eviction or awaiting-write entry holds the read candidate's line, and a memory read starts only for that candidate with no such entry | k-induction, k = 4 |
| `bank_filter_exclusive` | `bt_bank_decide`, 16 sets | the filter row written by a P3 decision gives an exclusive entry at most one holder, and E goes only to the sole holder | k-induction with Bitwuzla, k = 1 |
| `bank_replay` | `bt_bank_replay` | strict age order, an awake entry is always offered and only older entries pass it, and the pick is fed by the RAM row read one cycle ahead or by the bypass register | k-induction, k = 2 |
| `rr_arbiter` | `bt_rr_arbiter`, four requesters | a held request is granted after at most three grants to others | pdr |
| `mramc_write` | `bt_mramc_subarray`, four rows, macro timing model | an entry starts only when the engine is free and finishes once, and is freed only after one verified write or a compare that found no changed word | pdr |
| `mramc_write_bound` | the same | with no restart and no verify failure, an entry offered to the idle engine at any time leaves within 158 cycles of the first cycle of the offer under a read stream to its sub-array, and the finishing entry is the one that started | k-induction, k = 2 |
| `mramc_queue` | `bt_mramc`, 8 sets, way 0 of each set | a forwarded read returns its row as it was when the read was accepted, a merge into an active entry (or one starting in that cycle) marks it for a restart, a merge keeps its entry unless the retirement takes the line in that cycle, a merge that meets the finish leaves the entry queued, a restarted entry ends with a requeue and stays at the head, and an engine starts only the head of its own sub-array's order and only when free | k-induction with Bitwuzla, k = 1 |
| `mramc_queue_order` | the same | the above, and each engine starts the oldest queued entry of its sub-array | k-induction with Bitwuzla, k = 1 |
| `mramc_port_wait` | `bt_mramc`, 8 sets, any row | an idle engine with a queued head starts, and a retirement request is raised, within 4 cycles (`a_start_wait`, `a_retire_wait`) | k-induction, k = 1 |

`make formal` passed the first ten in 275 s with two jobs on a loaded 8-core machine (148 s for the longest, `bank_filter_exclusive`). `make formal` then passed all thirteen in 178 s on the same shared machine (110 s for the longest, `mramc_queue_order`). Three runs of `mramc_queue` alone took 75 s, 42 s and 40 s (25 s to 30 s for three more after the harness was reformatted), three of `mramc_queue_order` 173 s, 103 s and 104 s, and three of `mramc_port_wait` 9 s to 11 s. `make formal-faults` plants sixteen deliberate test bugs (`dv/formal/faults.tsv`) in copies of their units. The first eleven were each found (270 s), `F12`, added with the replay RAM, was found with `F6` in a run of the `bank_replay` faults alone, and `F13` to `F16` were found in runs of the faults of the write-queue proofs. The contracts each proof assumes are in `doc/verification.rst`, "Formal proofs".

### Coverage

`make coverage` merges the coverage files of the tests of `dv/tests.txt` with `verilator_coverage` and reports, by unit, the line and branch points of the shipped RTL (every file of `rtl/bt_l2.f` except the bound checkers, cover modules and bind files) and every cover point of `doc/verification.rst`, which are `cover property` statements in cover modules bound like the checkers. Within `make ci` it reads the files that the test run wrote on its coverage builds. It fails below 90% of lines or of branches, when a test that is not a known failure failed or wrote no file, when a shipped file with an always or initial block is built by no test, and when a cover point is never hit, unless the miss is listed in `dv/known_issues.txt` (`doc/verification.rst`, "Known misses"). An exclusion is a line of `dv/coverage_waivers.txt`, only for code that cannot be reached, and the file is empty.

| Unit | Lines | Branches |
| --- | --- | --- |
| `rtl/axi` | 29 of 29 (100.0%) | 38 of 38 (100.0%) |
| `rtl/bank` | 373 of 380 (98.2%) | 749 of 758 (98.8%) |
| `rtl/ecc` | 45 of 45 (100.0%) | 46 of 46 (100.0%) |
| `rtl/ingress` | 78 of 78 (100.0%) | 80 of 80 (100.0%) |
| `rtl/lib` | 5 of 5 (100.0%) | 12 of 12 (100.0%) |
| `rtl/maint` | 31 of 31 (100.0%) | 28 of 28 (100.0%) |
| `rtl/migrate` | 40 of 41 (97.6%) | 71 of 72 (98.6%) |
| `rtl/mramc` | 98 of 100 (98.0%) | 170 of 170 (100.0%) |
| `rtl/place` | 74 of 74 (100.0%) | 78 of 78 (100.0%) |
| `rtl/pwr` | 97 of 116 (83.6%) | 198 of 208 (95.2%) |
| `rtl/regs` | 95 of 100 (95.0%) | 72 of 72 (100.0%) |
| `rtl/top` | 7 of 7 (100.0%) | 14 of 14 (100.0%) |
| all shipped RTL | 972 of 1,006 (96.6%) | 1,556 of 1,576 (98.7%) |

These are the figures of `make coverage` in that `.ci/run`, from the coverage files of all 251 tests. All 136 cover points were hit, and no point is waived. Verilator counts line points per statement block, not per source line.

### Mutants

`dv/mutants.tsv` lists deliberate one-line test bugs, which are never switched on in the product. `make mutants`, part of `make ci`, applies each row to a copy of the tree under `build/mutants` and checks that it is caught: a test row rebuilds only its test's testbench, compiling at -O0 only the generated C++ files the fault changes and taking the rest from the compiler cache, and runs the test, which must fail; a `formal:<proof>` row runs that proof on the copy, which must find a counterexample; a row whose waiver begins with `equivalent:` runs its eqy proof, which must pass. A build error, a missing line, the runner's wall-clock limit (900 s), a proof error or time-out and an undecided equivalence are never a kill and fail the target, while the testbench's own cycle watchdog is a kill. A row leaves the table only if it does not build or its line is gone, later draws only add rows, and at most two rows may be waived. Each row keeps its logs and results, and its copy of the tree and compiled testbench are removed once it has run, because the whole table left about 11 GB behind. The table has 3,600 s (`MUTANT_LIMIT`). At the limit every running row is stopped and counts as stopped, every row not yet started counts as not run, and both fail the target.

No row of the table has been redrawn or given another fault. M14 (the read-hazard loop of `bt_mshr` reading one entry past its arrays, which simulation reads as a fixed value) is now caught by the proof `mshr_read_hazard`, and M16 (the early bank wake raised for the wrong banks) by `top_gate_wake_small`, which checks that idle banks keep their clocks stopped while another bank takes traffic, so neither is waived any more. M31 is proved equivalent by eqy inside `make mutants`. M32 left the table once while it survived, against the table's rule, and is back on the same statement, killed by `bank_migrate_fill_busy`. M17 (`bank <= NUM_BANKS` in the header of the response crossbar loop of `bt_ingress`) left early with no recorded reason; the same fault on today's loop header does not build (Verilator stops on `port_if[4]`), so it stays out. `doc/verification.rst` ("Mutants") gives the table's whole history.

In that `.ci/run` the whole table ran in one pass (763 s on 8 jobs, 5,253 CPU s of builds): 53 rows were killed, M31 was proved equivalent, and no row survived or was waived. Rows M04, M45 and M50 of `bt_mramc` name the same statements as before at the lines the shorter queue-line read path moved them to.

Rows M45 to M55 were not drawn. Each was written for one assertion that had no planted fault (`a_retire_wait` of the MRAM controller checker and the seven remaining assertions of the copy checker) or for one check of a new bank test (M53, a poisoned demoted line answered from its buffer, M54, a moved line's reused bit, and M55, the eviction event of a dropped demotion). `make mutants ROWS="M45 M46 M47 M48 M49 M50 M51 M52 M53" JOBS=2` killed all nine in 168 s (133 CPU s of builds), after first choices for M48 to M50 had survived or fired another assertion. The target assertion of rows M45 to M52 fired in the first failing cycle, alone except for M48, beside `a_demoted_line_in_no_way`, and M50, beside the controller's `a_retire_data`, which checks the same handshake (`doc/verification.rst`, "Checker rows of the mutant table"). `make mutants ROWS="M54 M55" JOBS=2` killed both in 22 s through the checks of `bank_move_reused` and `bank_evict_demote_drop`. The whole table, these rows included, ran in the `.ci/run` above.

### CI time

`.ci/run` runs `make -k ci` on all cores: lint, elab, test (every test of `dv/tests.txt` once, on builds with line, branch and user coverage), formal, coverage (the merge only) and mutants. Each testbench is built once per configuration, one jobserver shares the cores between Verilator runs, C++ compiles and simulations, and the longest build and its tests start first. Tasks, tests and the larger scoreboard functions of the bank and top-level testbenches are kept out of line (`doc/verification.rst`, "Testbench builds"), which cut the bank testbench from 51.6 MB of C++ to 22.5 MB and the top-level testbench from 214 MB to 133 MB (about 31 MB and 165 to 168 MB in the `.ci/run` of this tree).

The `.ci/run` of the tree that lands (72b6662, before this README's figures, a clean clone with an empty HOME, 8 cores, nothing else running) passed in 43 minutes:

| Target | Result | Time |
| --- | --- | --- |
| lint | pass | 27 s |
| elab | pass | 215 s |
| test | 251 of 251 passed | 1,231 s: 20 builds in 6,380 CPU s (the two top-level builds 1,473 and 1,448 CPU s, a bank build about 470), 251 runs in 3,165 CPU s |
| formal | 13 of 13 proofs | 325 s (205 s for `mramc_queue_order`) |
| coverage | 96.6% of lines, 98.7% of branches, 136 of 136 cover points | 6 s |
| mutants | 53 rows killed, M31 proved equivalent | 763 s (5,253 CPU s of builds) |
| total | | 2,568 s (43 minutes), 15,883 CPU s, 132 minutes per core on two cores |

The figures of Measured results, Coverage and Mutants come from this run. A `.ci/run` of 4fac71f, whose code is that of the tree that lands, passed with the same counts in 3,095 s beside the full-size synthesis. `make mutants` removes each row's copy and testbench after it has run, waits for a jobserver token no longer than the table's time limit and prints each row as it ends, and `.ci/run` prints the free disk space and memory at its start, because a full disk once stopped the table.

| List | Run by | Tests |
| --- | --- | --- |
| `dv/tests.txt` | `make test`, in CI | every test not listed below |
| `dv/regress.txt` | `make regress`, before each release | `energy_read_heavy`, `energy_write_heavy`, `energy_mixed`, `energy_streaming`, `top_long_full`, `top_long_full_learned`, and the eight 50,000-operation runs `top_regress_small_s401` to `s404` (16 sets per bank) and `top_regress_full_s411` to `s414` (1,024 sets per bank) |

No test is on both lists, and `make test` and `make regress` fail if one is. The energy comparisons need their own build of the whole cache, and the long runs take several minutes each. The long runs have learned placement, migration, prefetch, patrol scrub, clock and pair gating, maintenance and late snoop answers on at once, with 30 to 50% backpressure on every core and AXI channel. `make regress` passed whole on the tree that lands (Measured results).

### Layout

At full size `bt_l2` maps to about 3.0 million cells, too many to place and route whole on these machines. `make pnr` lays the block out unit by unit with the stock flow scripts, one configuration (`syn/pnr/config.mk`, which reads `syn/config.mk`) and one SDC (`syn/pnr/constraints.sdc`), and `UNIT=<run>` picks a line of `syn/pnr/units.txt`. Each line names a run, its top, the core utilization, the parts left out as black boxes and the top's parameters. A run synthesizes its top, places, builds the clock tree, routes and times the routed design with its SPEF at the WC and BC corners. It passes with every net routed, no DRC violation, no negative setup or hold slack at either corner, every register clocked and every endpoint constrained. `scripts/pnr_report.py` prints one line per run (cells, macros, area, utilization, the worst setup and hold slack at WC and at BC, DRC count, unclocked registers, unconstrained endpoints, unrouted nets, tree) and fails on a missing report, section or count. Where a run has the `clk_free` port (the banks' patrol interval counter), `clk_free` is a clock of the same period, so its registers and their paths to the gated bank clock are timed. The outputs that carry a gated bank clock are listed apart and not counted as unconstrained, because the bank's own runs time that clock.

Units with a set count run at 16 sets per bank, the smallest size the RTL accepts. The set count sets the depth of the arrays and the width of the set fields, while the pipeline, MSHRs, queues and flip-flop arrays keep their full size. Units without a set count run at full size. A bank is split into its parts, and its pipeline and data path again into theirs, and the logic that joins the parts of a unit has its own glue run with the parts as black boxes (`syn/pnr/glue.tcl`). Ports that reach no cell of the glue are plain wires between the parts and are listed in `wires_only.txt` of the run. Every port is constrained from its class in the boundary timing table of `doc/architecture.rst`.

Port delays count from the clock pin of one register of the unit (the first that OpenSTA lists among those that reach an output through logic alone), not from the clock port, so the registers of a neighbour are taken as clocked by the same balanced tree. Timed from the port, the minimum input delay of 0 ps charged the whole insertion delay of the unit's own tree to every input as hold, and the first `bt_axi` run stopped in clock tree synthesis on it (below). Runs on trees before ff5661f were timed from the port.

RAMs map onto the ASAP7 fakeram and fakeregfile macros as in `make synth` (`ADDITIONAL_LEFS`, `ADDITIONAL_LIBS`, a 2 um halo, `GDS_ALLOW_EMPTY`). The platform has no MRAM macro, so every MRAM sub-array and tag-shadow MRAM stands in as an SRAM macro of its width (`bt_mram_sram`), and the layout gives the area and timing of SRAM in their place. The MRAM latencies come from the controller's counters and do not change with the stand-in.

Every module of `bt_l2` lies inside at least one run (`python3 syn/pnr/coverage.py` elaborates `bt_l2` at 16 sets and fails if a module is in none; 79 modules, none left out). The count includes the bound RAM address checker (`bt_ram_addr_checker`), which is empty in synthesis and is left out of the table below.

| Run | Modules |
| --- | --- |
| `bt_l2_glue` | `bt_clock_gate`, `bt_l2` |
| `bt_maint` | `bt_maint` |
| `bt_regs` | `bt_regs`, `bt_regs_counters` |
| `bt_axi` | `bt_axi`, `bt_axi_read`, `bt_axi_write`, `bt_flop_fifo`, `bt_ram_sp`, `bt_ram_sp_macro`, `bt_rr_arbiter` |
| `bt_ingress` | `bt_flop_fifo`, `bt_ingress`, `bt_ingress_egress`, `bt_ingress_prefetch`, `bt_ingress_req_port`, `bt_ingress_srsp_port`, `bt_rr_arbiter` |
| `bt_place` | `bt_flop_fifo`, `bt_place`, `bt_place_slice`, `bt_place_terms`, `bt_place_update`, `bt_place_xbar`, `bt_ram_sp`, `bt_ram_sp_macro`, `bt_rr_arbiter` |
| `bt_pwr_glue` | `bt_pwr`, `bt_pwr_gate`, `bt_pwr_pair`, `bt_pwr_walk` |
| `bt_pwr_shadow_glue` | `bt_ecc_bch_enc`, `bt_flop_fifo`, `bt_pwr_crc32`, `bt_pwr_shadow`, `bt_pwr_shadow_checkpoint`, `bt_pwr_shadow_restore` |
| `bt_pwr_slot` | `bt_mram_macro`, `bt_mram_sram`, `bt_pwr_slot`, `bt_ram_sp` |
| `bt_pwr_decode` | `bt_ecc_bch_dec` |
| `bt_bank_glue` | `bt_bank` |
| `bt_bank_inq` | `bt_bank_inq`, `bt_ram_1r1w`, `bt_ram_1r1w_macro` |
| `bt_bank_reports` | `bt_bank_errors`, `bt_bank_reports`, `bt_ecc_scrub` |
| `bt_bank_activity` | `bt_bank_activity`, `bt_bank_power` |
| `bt_bank_replay` | `bt_bank_replay`, `bt_ram_1r1w`, `bt_ram_1r1w_macro` |
| `bt_bank_select` | `bt_bank_select` |
| `bt_mramc` | `bt_ecc_bch_dec`, `bt_ecc_bch_enc`, `bt_mram_macro`, `bt_mram_sram`, `bt_mramc`, `bt_mramc_fifo`, `bt_mramc_read`, `bt_mramc_subarray`, `bt_ram_1r1w`, `bt_ram_1r1w_macro`, `bt_ram_sp`, `bt_ram_sp_macro` |
| `bt_bank_data_glue` | `bt_bank_data` |
| `bt_bank_refetch` | `bt_bank_refetch` |
| `bt_mshr` | `bt_mshr` |
| `bt_bank_egress` | `bt_bank_egress` |
| `bt_bank_pipe_glue` | `bt_bank_drain`, `bt_bank_pipe`, `bt_bank_read_errors` |
| `bt_bank_migrate` | `bt_bank_migrate`, `bt_migrate` |
| `bt_bank_match` | `bt_bank_candidates`, `bt_bank_match` |
| `bt_bank_stages` | `bt_bank_stages`, `bt_maint_atomic` |
| `bt_bank_arrays` | `bt_bank_arrays`, `bt_bank_rows`, `bt_ecc_secded_dec`, `bt_ecc_secded_enc`, `bt_ram_sp`, `bt_ram_sp_macro` |
| `bt_snoopf` | `bt_bank_rows`, `bt_ecc_secded_dec`, `bt_ecc_secded_enc`, `bt_ram_sp`, `bt_snoopf` |
| `bt_bank_place` | `bt_bank_place`, `bt_ram_1r1w` |
| `bt_bank_decision` | `bt_bank_complete`, `bt_bank_decide`, `bt_bank_decision`, `bt_bank_lookup`, `bt_bank_migration`, `bt_bank_outcome`, `bt_bank_request`, `bt_bank_step`, `bt_bank_victim` |


| Run | Cells | Macros | Area (um2) | Utilization | Setup WC (ps) | Hold BC (ps) | Setup BC (ps) | Hold WC (ps) | DRC | Unclocked | Unconstrained | Unrouted | Result | Tree |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `bt_maint` | 1,133 | 0 | 127.1 | 44.6% | +452.7 | +22.7 | +545.8 | +42.4 | 0 | 0 | 0 | 0 | pass | b22216f |
| `bt_l2_glue` | 182 | 0 | 9.8 | 4.9% | +522.3 | +21.0 | +580.8 | +46.5 | 0 | 0 | 0 | 0 | pass | b22216f |
| `bt_pwr_glue` | 4,330 | 0 | 317.6 | 1.5% | +178.6 | +15.9 | +521.1 | +37.0 | 0 | 0 | 0 | 0 | pass | 43f619b |
| `bt_bank_glue` | 559 | 0 | 29.2 | 2.4% | +351.5 | +42.1 | +602.8 | +85.7 | 0 | 0 | 0 | 0 | pass | bb38192 |
| `bt_bank_activity` | 1,568 | 0 | 123.3 | 3.0% | +226.0 | +28.1 | +533.7 | +58.4 | 0 | 0 | 0 | 0 | pass | bb38192 |
| `bt_bank_refetch` | 9,349 | 0 | 1,135.7 | 42.2% | +289.1 | +20.6 | +552.7 | +44.0 | 0 | 0 | 0 | 0 | pass | b22216f |
| `bt_bank_data_glue` | 4,346 | 0 | 275.5 | 2.1% | +191.2 | +42.6 | +486.1 | +87.4 | 0 | 0 | 0 | 0 | pass | bb38192 |
| `bt_bank_reports` | 16,441 | 0 | 2,272.2 | 41.4% | +96.0 | +18.9 | +352.8 | +43.9 | 0 | 0 | 0 | 0 | pass | b22216f |
| `bt_regs` | 27,658 | 0 | 3,344.6 | 45.5% | +80.7 | +44.8 | not checked | not checked | 0 | not checked | not checked | 0 | pass with the older checks, ports timed from the clock port | c16c9f3 |
| `bt_bank_power` | 1,294 | 0 | 100.1 | 2.8% | +382.6 | +25.2 | not checked | not checked | 0 | not checked | not checked | 0 | pass with the older checks, run since replaced by `bt_bank_activity` | d64861a |
| `bt_bank_pipe_glue` | 6,595 as synthesized | 0 | 658.5 at the floorplan | 1% | not reached | not reached | not reached | not reached | not reached | not reached | not reached | not reached | stopped by the kernel in detailed routing at 23.2 GB | 7dea810 |
| `bt_bank_replay` | 6,552 at the floorplan | 13 | 2,157.4 at the floorplan | 25% | not reached | not reached | not reached | not reached | not reached | not reached | not reached | not reached | failed hold repair in clock tree synthesis | 78afa8f |
| `bt_bank_match` | 11,831 as synthesized | 0 | 1,527.7 at the floorplan | 6% | -570.4 (flow estimate after global routing) | not reached | not reached | not reached | not reached | not reached | not reached | not reached | stopped in detailed routing at 8.1 GB | 86ad2a9 |
| `bt_axi` | 42,149 | 12 | 6,813.3 | 43.3% | not reached | not reached | not reached | not reached | not reached | not reached | not reached | not reached | stopped in detailed routing | ff5661f |
| `bt_bank_select` | 23,462 as synthesized | 0 | 2,280.9 as synthesized | 40% | not reached | not reached | not reached | not reached | not reached | not reached | not reached | not reached | failed in pin placement: 20,277 port bits for 3,168 pin positions | bb38192 |
| `bt_bank_migrate` | 17,433 as synthesized | 0 | 2,314.6 as synthesized | 40% | not reached | not reached | not reached | not reached | not reached | not reached | not reached | not reached | failed in pin placement: 4,712 port bits for 3,188 pin positions | 57bd3ee |
| `bt_bank_place` | 20,406 | 0 | 2,784.7 | 41.8% | -55.5 | +27.4 | +242.8 | +54.6 | 0 | 0 | 0 | 0 | fails setup at WC | 57bd3ee |

The figures are the report lines of `make pnr UNIT=<run>` (`scripts/pnr_report.py`) at 2,083 ps, and the tree is the commit each run was made on. The runs of b22216f, 43f619b, bb38192 and 57bd3ee judge all four corner checks, the unclocked registers and the unconstrained endpoints. The modules of the five runs of b22216f and of `bt_pwr_glue` (43f619b) are the same in the tree that lands, and the one change of `bt_bank_pkg` since then, a field of the MSHR entry, is in a type none of them uses. `bt_bank_glue`, `bt_bank_activity`, `bt_bank_data_glue` and `bt_bank_select`, which carry the MSHR entries, were laid out on bb38192, whose RTL for those units is that of the tree that lands except one line of `bt_bank_select` (below). `bt_bank_migrate` and `bt_bank_place`, which the eviction event of a dropped demotion changed, were laid out on 57bd3ee, whose RTL is that of the tree that lands but for the bound event-queue checker, which synthesis does not read. The tile buffers of the RAM wrappers and the shorter read paths of the MRAM controller's queue lines and the replay buffer's request RAM change no run that passes, because none of those runs holds a macro, `bt_mramc` or `bt_bank_replay` (the bank glue keeps the last two as black boxes with unchanged ports), and `syn/pnr/boundary.py` gives every port of a run without tile buffers the class it had. `bt_bank_replay` was laid out again on 78afa8f, whose RTL is that of the tree that lands, and `bt_mramc` is above the 60,000 cells a run may have. Of the 29 runs of `syn/pnr/units.txt`, eight pass these checks (`bt_maint`, `bt_l2_glue`, `bt_pwr_glue`, `bt_bank_glue`, `bt_bank_activity`, `bt_bank_refetch`, `bt_bank_data_glue` and `bt_bank_reports`), `bt_regs` and `bt_bank_power` passed only the older checks (setup at WC and hold at BC), `bt_bank_replay` and `bt_bank_place` fail timing, `bt_bank_select` and `bt_bank_migrate` fail in pin placement, `bt_axi`, `bt_bank_pipe_glue` and `bt_bank_match` were stopped, and 13 have no result (known issues). The runs touched by the MSHR entry field that were not laid out again are `bt_mshr` and `bt_bank_decision`, both above the 60,000 cells a run may have, and `bt_bank_pipe_glue` and `bt_bank_match`, whose detailed routers were stopped for memory. `bt_l2_glue` has no edge-triggered register of its own, so its ports are still timed from the clock port. An earlier `bt_l2_glue` run, with the gated bank clocks constrained as data outputs, failed setup at -515.6 ps, and the gated clocks now have their own port class. In `bt_bank_reports` clock tree synthesis builds a tree of its own for `clk_free` (32 sinks), and the worst setup path at WC runs from `mram_issue` to a `read_line` register of `u_errors`.

The runs of b22216f, 43f619b, bb38192 and 57bd3ee shared the machine with a full-size synthesis and test builds and ran with `NUM_CORES=2`. Peak memory is the largest resident set of one process of the flow (`time.txt` of the run).

| Run | Wall time | Peak memory | Tree |
| --- | --- | --- | --- |
| `bt_maint` | 12 min 3 s | 1.3 GB | b22216f |
| `bt_l2_glue` | 8 min 52 s | 1.0 GB | b22216f |
| `bt_pwr_glue` | 24 min 27 s | 6.0 GB | 43f619b |
| `bt_bank_glue` | 2 min 21 s | 1.2 GB | bb38192 |
| `bt_bank_activity` | 5 min 45 s | 2.3 GB | bb38192 |
| `bt_bank_refetch` | 1 h 7 min 35 s | 3.4 GB | b22216f |
| `bt_bank_data_glue` | 7 min 27 s | 3.0 GB | bb38192 |
| `bt_bank_reports` | 1 h 17 min 3 s | 5.7 GB | b22216f |
| `bt_bank_power` | 24 min 19 s | 2.3 GB | d64861a |
| `bt_bank_replay` | 6 min 7 s, to the failure | 0.5 GB | 78afa8f |
| `bt_bank_pipe_glue` | 14 min 13 s, to the stop | 23.2 GB | 7dea810 |
| `bt_bank_match` | 19 min 57 s, to the stop | 8.1 GB | 86ad2a9 |
| `bt_bank_select` | 7 min 40 s, to the failure | 0.5 GB | bb38192 |
| `bt_bank_migrate` | 1 min 31 s, to the failure | 0.4 GB | 57bd3ee |
| `bt_bank_place` | 43 min 58 s | 6.7 GB | 57bd3ee |

`bt_bank_power`, `bt_bank_stages` and `bt_bank_match` have far more pins than their cells need room for. At 40% the die of `bt_bank_power` (2,343 pins) had a perimeter of 61.4 um against the 224.9 um its pins need, and its first run stopped in pin placement, so it runs at 2% like a glue run. `bt_bank_stages` (5,506 pins) is set to 12% and `bt_bank_match` (6,053 pins) to 6% for the same reason. The bank glue could not start, because `bt_bank_power` is instantiated inside `bt_bank_activity` and `syn/pnr/glue.tcl` black-boxes only parts that the glue's own top instantiates. `bt_bank_activity` is now a run of its own with `bt_bank_power` inside it, and the bank glue black-boxes it whole.

`bt_bank_select` has the same problem at a larger scale. Its 77 ports carry 20,277 bits around 6 flip-flops (the MSHR buffers 4,096, the input queue heads 2,332, the two egress allocations 2,272 each, the MSHR entries 2,024 and each pass stage 799), so at 40% its die of 77.5 um has room for 3,168 pins, and its first layout stopped in pin placement. A die sized by its pins would be about 487 um square, about 1% utilization and larger than the die of `bt_bank_pipe_glue`, whose detailed router was stopped at 23.2 GB, so the run needs narrower ports or a split before it is tried again. Before placement, after the floorplan's repair, the flow estimated -4.4 ps of setup at WC on a path through the unit from `mshr` to `p0`, with 624.9 ps of budget on each side. The run was made on bb38192, and the tree that lands changes one line of `bt_bank_select` (the event FIFO room kept for a pass in P5), which does not change its ports.

`bt_bank_migrate` is pin-bound as well, which the table did not allow for. Its 4,712 port bits (the P4 and P5 passes of 794 bits each and five 512-bit lines) need a die side of about 113 um, and at 40% its die is 78.1 um square with room for 3,188 pins, so its first layout stopped in pin placement. A utilization of about 19% or lower would give its pins room, which has not been tried.

`bt_bank_place` was laid out whole for the first time and fails setup at WC on three endpoints, the read data register of its decision array (-55.5, -51.0 and -46.1 ps), with the next endpoint at +251.6 ps. The path runs from the `read_index` port through an input buffer, two placement buffers (fanout 58) and the 1,024-to-1 read multiplexer of the 3,072-bit decision array, which stays in flip-flops below the 4,096-bit macro threshold. `syn/pnr/boundary.py` classes `read_index` as a port that ends at a register, because it counts every memory cell as sequential, so the port gets 1,458.1 ps of input delay (70% of the period) and the unit keeps about 592 ps for a path of 647.6 ps. Clock tree synthesis left -54.3 ps after 244 resizes and 28 buffers. The class is right for a RAM macro, whose address is registered at its pins, and wrong for a flip-flop array, so other runs with small arrays in flip-flops can have the same wrong class. The decision array is read by the P0 pass, whose signature index leaves `bt_bank_select` through logic, so on the assembled bank the path has logic on both sides.

`bt_bank_replay` and `bt_bank_inq` each hold 13 `fakeregfile_32x46` macros (102 um2 each, 210 um2 with the halo). At 40% the macros and their halos would take about half of the core of `bt_bank_replay`, so it runs at 25%. `bt_bank_inq` has 5,060 um2 of cells beside its macros and is set to 35% to leave routing room at the macro pins, a first choice that has not been laid out. In `bt_bank_replay` (78afa8f, the RTL that lands) the floorplan's worst setup slack is +301.5 ps, and the setup repair of clock tree synthesis took the read address pins of the request RAM from -15.6 ps to +16.9 ps with three resized cells, short of its 20 ps margin on two endpoints. Hold then failed on the write data pins of the request RAM, which take `insert_req` straight from the port. The macro needs 50 ps of hold at every data pin and the port gives 0 ps of minimum delay, so 585 endpoints started at -72.2 ps. The repair stopped at the flow's buffer limit after 1,753 hold buffers, at -9.4 ps against its 20 ps margin. The run before the shorter read path (70c7f90) stopped the same way at -23.1 ps, and its setup before placement was limited by the path from `releases` through the replay pick to the read enables of all 13 macros (-275.9 ps after the floorplan repair).

The bank pipeline glue first stopped in the floorplan with a crash in OpenSTA. The reference register of its port delays drove nothing in the glue, and the floorplan's removal of dead logic deleted it under the constraints. The reference is now the first register that reaches an output through logic alone, and the crash is gone on the same netlist (checked by hand in OpenROAD, which crashes with the old constraints and times the netlist with the new ones). The rerun then reached detailed routing, where the router grew to 9.3 GB at 10% and 19.2 GB at 20% of its first iteration and was stopped by the kernel at 23.2 GB. At 1% the die is 258.6 um square (65,806 um2 of core for 658.5 um2 of cells), while its 6,227 pins need a side of about 150 um (3.5%). We have not found why the router needs that much memory, and the run should not be repeated on a shared machine until we have.

`bt_bank_match` fails setup on real paths of the RTL. After global routing the flow estimates -570.4 ps at WC (total -4.5 ns, 21 endpoints), and the worst endpoints below come from timing its global-route database (`5_1_grt.odb`) by hand in OpenROAD with placement parasitics, outside any make target. Its detailed router then grew as the pipeline glue's did (5.2 GB at 10% of the first iteration) and was stopped at 8.1 GB to protect the other work of the machine. Both runs have a die sized by about 6,000 pins.

| Startpoint | Endpoint | Slack at WC | Path |
| --- | --- | --- | --- |
| `lookup_valid[5]` (input, half the period) | `step_busy` register | -542.3 ps | way pick from the step way, line compare against the MSHRs and eviction entries, 19 gates and 16 buffers after clock tree synthesis |
| `p1_pass[769]` (input) | `p1_match[27]` to `p1_match[33]` (outputs) | -242.2 to -179.5 ps | not traced |
| `lookup_tag[123]` (input) | `candidates[28]` to `candidates[38]` registers | -209.8 to -177.9 ps | not traced |

Port classes (`syn/pnr/boundary.py`) of `bt_bank_egress` had not finished after 41 minutes at low priority, because the walk from each input queued the outputs of a wide cell once per input bit. Each cell is now entered once per walk, which gives the same classes on `bt_maint`, `bt_bank_power` and `bt_l2_glue` and takes 22 s on `bt_bank_egress`.

The runs without a result were synthesized alone (`make pnr UNIT=<run> PNR_STEP=synth`) to order them by size. These trees differ from one another only in `syn/pnr`, which does not change synthesis. `bt_ingress` and `bt_place` have the figures of their unit synthesis above.

| Run | Cells as synthesized | Tree |
| --- | --- | --- |
| `bt_bank_stages` | 15,528 | 29fc65c |
| `bt_pwr_slot` | 16,959 | d64861a |
| `bt_snoopf` | 19,919 | 8311863 |
| `bt_pwr_decode` | 21,442 | 8311863 |
| `bt_pwr_shadow_glue` | 21,963 | 7dea810 |
| `bt_bank_inq` | 39,788 and 13 macros | 7dea810 |
| `bt_bank_decision` | 74,947 | 7dea810 |
| `bt_mramc` | 89,003 | 18fff69 |
| `bt_mshr` | 90,632 | 8311863 |
| `bt_bank_egress` | 113,940 | 381958e |
| `bt_bank_arrays` | 116,574 | 0eb9349 |

`bt_regs` took 2 hours 20 minutes and 7.8 GB at most, 93 minutes of it in detailed routing. It ran with the ports timed from the clock port, and its clock tree synthesis added 4,121 hold buffers for the insertion delay (133 to 241 ps). Timed with the leaf reference on its placed tree, before routing, the same netlist has -89.8 ps setup at WC on `paddr` through those buffers to a counter register, so the row holds for the older constraints only. The `bt_axi` row gives the figures after global routing (flow estimates of +38.1 ps setup and +20.0 ps hold), because the run was stopped in the first iteration of detailed routing to end within the working window. Its first run, on c16c9f3 with the ports timed from the clock port, stopped in clock tree synthesis: 7,774 endpoints started with hold slack down to -351.6 ps, the worst on a data pin of a first-beat macro, and the repair reached the flow's buffer limit after 8,197 hold buffers with -304.3 ps left. The second run met hold in clock tree synthesis with 1,156 buffers.

`bt_pwr` at 16 sets per bank synthesizes to 468,436 cells and 73,187.9 um2 with no macro (`make pnr UNIT=bt_pwr PNR_STEP=synth` on ff5661f, while the table still had a whole `bt_pwr` run, 16 minutes, after which the corner checks fail because there is no layout), far above the 60,000 cells a run may have. Each of the four tag shadows holds about 117,000 cells. About 60,600 of them are its four MRAM stand-ins, which at 16 sets map to flip-flops (3,843 per stand-in) rather than to a macro, and 21,500 are its BCH decoder. `bt_pwr` is therefore split like the bank into a glue run with the four shadows as black boxes (`bt_pwr_glue`, about 1,700 cells) and one shadow at the parameters `bt_pwr` gives it, split again into its own glue (`bt_pwr_shadow_glue`, about 34,500 cells), one slot (`bt_pwr_slot`, about 15,200 cells) and its BCH decoder (`bt_pwr_decode`, about 21,500 cells). The estimates come from the hierarchy of that synthesis. `python3 syn/pnr/coverage.py` passes on the new table (77 modules, none left out) and `syn/pnr/boundary.py` classes the ports of all four new runs, and `bt_pwr_glue` passes (above, 12 minutes), while the other three have not been laid out. The utilization of 30% for the shadow glue, which has logic of its own, is a first choice.

### Gate-level test

`make gate` checks the synthesized netlist of `bt_l2` at 16 sets per bank in two ways, outside CI. The reset check (`dv/gate/tb_gate_x.sv`) runs in Icarus with the ASAP7 cell models (`$FLOW_HOME/platforms/asap7/verilog/stdcell`, the RVT files and `empty.v`) and our macro models (`dv/ramsyn/macro_models.sv`), so every flip-flop and macro word starts at X. It holds every valid input low and every ready input high, releases reset after 32 cycles and samples every valid, ready, interrupt and handshake output of every port once per cycle until 200 cycles after `l2_ready` rises. One unknown bit, or no `l2_ready` within 20,000 cycles, fails it. `top_flows_small` then runs in Verilator against the netlist (`dv/gate/bt_l2_gate.sv`), with our own models of the sequential cells (`dv/gate/asap7_seq_models.sv`), because Verilator does not take the PDK's user primitives. The testbench reads each bank's gated clock, event outputs and predictor events from the ports of the bank instances, which the netlist keeps.

Icarus is run without the specify blocks of the cell models (`-gno-specify`). Every path delay and timing-check limit in them is zero, so they add memory and no behaviour.

Before the block, the same kind of check runs on a small unit through the same flow (`make gate-unit`, `GATE_UNIT`, by default `bt_maint` at 16 sets). `dv/gate/unit_x.py` writes the testbench from the netlist's ports. Inputs whose names end in `ready` are held high and the others low, and outputs whose names end in `valid`, `ready`, `irq`, `busy`, `done`, `accept` or `deny` are checked for 200 cycles after reset. The script then plants an X in a copy of the netlist and the check must fail on it. The flop that drives a checked output keeps its power-up value (its D pin reads its own state), or, where no flop drives a checked output directly, that output is cut from its driver and tied to X.

| Netlist | Cells, macros included | Macros | Reset X check | Planted X | Make target |
| --- | --- | --- | --- | --- | --- |
| `bt_maint`, 16 sets | 918 | none | 1,200 bits over 200 cycles, none unknown | flop of `maint_if[0].op_valid` held, 200 unknown | `make gate-unit` |
| `bt_regs`, 16 sets | 22,747 | none | 400 bits, none unknown | flop of `irq` held, 200 unknown | `make gate-unit GATE_UNIT=bt_regs` |
| `bt_bank_replay` | 6,026 | 13 `fakeregfile_32x46` | 2,000 bits, none unknown | `pick_valid` cut, 200 unknown | `make gate-unit GATE_UNIT=bt_bank_replay GATE_UNIT_PARAMS=` |
| `bt_axi` | 37,000 | 12 `fakeram_64x22` | 4,200 bits, none unknown | `mem_if[0].rd_ready` cut, 200 unknown | `make gate-unit GATE_UNIT=bt_axi GATE_UNIT_PARAMS=` |
| `bt_place` | 32,342 | 48 `fakeram7_64x25` | 1,600 bits, none unknown | flop of `place_if[0].update_valid` held, 800 unknown | `make gate-unit GATE_UNIT=bt_place GATE_UNIT_PARAMS=` |

With the planted flop of `bt_maint` moved to `busy`, the X also reached `done` through the completion logic and its register (399 unknown bits), so X travels through the combinational cell models as well as the flop models. The macro models were checked by hand on the `bt_bank_replay` netlist. A request inserted through its ports came back unchanged on `pick_req` through the 13 register-file macros, and with `pick_req` added to the checked outputs and no request inserted, all 583 of its bits were unknown.

The synthesis of `make gate-netlist` (`make synth-flow BUILD=build/gate SYNTH_SETS=16`) wrote the 16-set netlist of `bt_l2` in 1 hour 11 minutes with 7.75 GB at most, on a machine shared with the full-size synthesis. Yosys took 1 hour 8 minutes and 3.75 GB, 70% of it (2,259 s) in ABC, and 22 to 30 minutes of that in the one shared bank body (523,807 AIG nodes). The 7.75 GB peak is the database write of the flow's synthesis step (OpenROAD, 2.5 minutes), which the gate-level test does not use. The netlist has 3,165,791 cells and 948 macros.

| Part of `bt_l2` at 16 sets | Cells | Share |
| --- | --- | --- |
| `bt_bank`, four instances of 594,710 | 2,378,840 | 75.1% |
| `bt_pwr` (four tag shadows of about 116,700, of which four MRAM stand-ins of about 15,100 and a BCH decoder of about 21,500 each) | 468,600 | 14.8% |
| `bt_ingress` | 226,609 | 7.2% |
| `bt_place`, `bt_axi`, `bt_regs` and the top | 91,742 | 2.9% |

Each bank holds about 93,000 flip-flops at 16 sets. The arrays that stay in flip-flops at every size keep their width, and at 16 sets the tag, state and age arrays are small enough for the flip-flop form of their RAM wrappers (20,788 flip-flops in `u_pipe.u_arrays`, against 11,256 in the MSHRs, 9,100 in the egress entries and 14,807 in the MRAM controller). The set count therefore shrinks the macros and not the logic, and the 16-set netlist is not much smaller in cells than the full-size run of 9020177 (4,006,693).

`make gate-bank` runs the check of `dv/gate/unit_x.py` on one bank of this netlist, the module that holds three quarters of its cells, with both bank clocks on the one clock and every neighbour replaced by idle inputs. Its Icarus build took 7.31 GB and 74 s and the run 66 s. All 3,400 checked bits (13 outputs over 200 cycles) were known. In a copy with the flop of `port_if.bank_ready` held at its power-up value, that output and `port_if.srsp_ready` were unknown in every cycle (400 bits). The line-valid bits of the tag-read response (`pwr_if.tag_rsp_line_valid`) are not checked, because they are data of the response, registered without reset beside its reset valid, and in a first run that checked them they were unknown in every cycle.

Neither check on the whole of `bt_l2` has a result. The Icarus compiler of `make gate-x` was stopped by the kernel for lack of memory twice, at 15.6 GB with the specify blocks and at 10.1 GB without them, both times before the compiler finished and while the timing step of the full-size synthesis held 7 to 12 GB. On the unit netlists the compiler takes about 10 KB per cell (254 MB for the 22,747 cells of `bt_regs`, 33 MB for the 918 of `bt_maint`). On the block netlist itself, once the full-size run had ended, it took 2.62 GB to read the netlist and build one 4,877-cell module (`u_axi.u_read`), and 7.31 GB in 82 s to build one bank (594,710 cells). That is about 7.9 KB per cell, which puts the whole block at about 28 GB. `make gate-x` therefore refuses to start when less memory is available than 10 KB per cell of the netlist (the unit figure, which leaves a margin over the bank's), because a compiler stopped by the kernel stalls every job on the machine first. `make gate-test` was not run. If Verilator keeps the four banks as one module, it sees about 1.38 million distinct cells, and at the 20 KB per cell that it took on `bt_regs` (456 MB for the 22,747 cells, then 78 CPU s of C++ compilation) the block needs about 28 GB, and `make gate-test` refuses to start on less. Building one bank of the block netlist alone, Verilator passed 10.5 GB within 2 minutes, still in its front end, and was stopped there to leave memory for the other jobs on the machine. The two block figures are extrapolations, not measurements, and both exceed the 23 GB of these machines. Against a stand-in that has the ports of the netlist's top and bank modules, the testbench side of `make gate-test` lints in Verilator with its hierarchical references resolved, and `dv/gate/tb_gate_x.sv` builds in Icarus and, with the outputs left undriven, fails on all 36 checked bits in every cycle and on the missing `l2_ready`.

## Known issues

Every failing test, missed target and feature not yet built is listed here, a line each.

- CI time. The `.ci/run` of this tree took 43 minutes (2,568 s) and 15,883 CPU s on 8 cores with nothing else running, over the half-hour aim, and 132 minutes of CPU time per core on two cores. The run of the previous tree took 1,222 s and 7,119 CPU s on the same kind of machine, with the same C++ sizes and every compile and mutant build taking about twice the CPU time here, and the release before that 2,200 s and 13,220 CPU s. We have not found what makes the CPU time of one build double from run to run.
- Testbench builds. Each top-level testbench build took about 1,460 CPU s with coverage in the `.ci/run` of this tree (165 to 168 MB of C++), against "a few CPU minutes", and a bank testbench build about 470 CPU s. The run of the previous tree took about 710 and 226 CPU s for the same builds, and earlier runs about 1,465 and 830 CPU s for the top-level build, and we have not found what makes them differ. Most of the top-level C++ is the design. The four banks are now one module with the bank index as a port, but Verilator 5.052 still writes the code of each instance on its own, so the build did not shrink (`doc/verification.rst`, "Bank copies"). Together with moving the tasks out of line this is our second attempt, and the figure stays listed as missed.
- Formal. `mramc_queue` proves the write queue of `bt_mramc` (merging, restarts, forwarding, the start of each sub-array's head) on way 0 of each of 8 sets, so at most 8 of the 16 entries are in use and each sub-array order holds two. With ways 0 and 1 the induction step was stopped undecided after 20 minutes with Bitwuzla and after about 5 minutes with Boolector, and other rows, ways and the full line are covered by the simulation assertions of `bt_mramc_checker` only. The per-sub-array arrival order is proved on the same rows by `mramc_queue_order`, which took 103 s to 400 s in four runs. The three write-queue proofs run at k = 1, so they have no row in `dv/mutants.tsv`, whose proof rows need a counterexample from the base case (`doc/verification.rst`). The simulation bound of a queued write (218 cycles, for the four sub-arrays that share one read issue) is worked out from the round-robin read issue and not proved. The proved bound of 158 cycles assumes that the reads ahead of an aged write issue as soon as the macro is free, and that the controller grants the queue-line port to an idle engine within 4 cycles, which `mramc_port_wait` now proves. In `bt_mshr_checker`, `a_read_hazard` and the entry half of `a_read_clear` fire against planted faults, but a read started without looking at the read hazard is caught by no bank test, because no test reaches a read candidate whose line an eviction entry holds. `mshr_read_hazard` covers the choice of a read, not an eviction of the same line that is allocated afterwards while the chosen read waits for `rd_ready`. `bank_read_evict` holds such a read and sends every writer of its line, and finds that the bank allocates no such eviction, but it cannot build the exact sequence through the bank's ports. The snoop-filter proof (`bank_filter_exclusive`) covers one P3 decision and assumes that the row read keeps the rules, that an MSHR pass comes after its snoops are answered, that a ReadUnique or CleanUnique MSHR serves its requester alone and that an MSHR that answers a core finds its line in the filter. The replay grant bound is counted in entries, not cycles.
- Timing at 480 MHz is not shown with wires. The full-size `make synth` of 78afa8f meets setup at the slow corner with +127.5 ps as synthesized and after `repair_design`, and its worst hold slack at the fast corner is -42.2 ps before any hold repair, from the AXI read data port to the first-beat macro. These figures carry no wire load, and no layout of a bank or of the block exists, so the block is not shown to close at 2,083 ps. In unit synthesis of the current pipeline (`make synth SYNTH_TOP=bt_bank_pipe`, tree bf81f93) the worst setup slack is +13.2 ps, from an SRAM data tile's row register through the P5 SECDED check to the `sram_error` port (31 cells), with 30% of the period outside the port, and no endpoint violates. We split its paths by their ends with OpenSTA on the netlist of that run (`report_checks` from register clock pins to register data pins, and from the input ports). The worst path between two registers has +192.7 ps and runs from the P1 tag register through the P2 tag decode and the compare of a set/way step's line against the MSHR, eviction, back-invalidation and replay tables to the registered step-busy flag (40 cells). The P3 decision has +444.1 ps between registers, from the registered snoop-filter hit way to the P4 MRAM row tag (35 cells). The worst path from an input port has +37.2 ps, from `cfg` to the same P4 register (32 cells), and `over_threshold`, `pair_off` and `replay_older` follow at +60.4, +65.1 and +83.2 ps. All four start at registers in neighbouring units, so the 625 ps left to them outside the unit is spent on a clock-to-output delay (107 to 135 ps at the `bt_bank_pipe` outputs) and the wire. The figures of `bt_bank_decision` (-1,215.4 ps) and `bt_bank_match` (-183.7 ps) come from the tree before the P5 data stage and no longer describe the design. `bt_bank_select` has -57.3 ps port to port with 30% of the period on every port (tree 31c69b6). The P5 users in `bt_bank_data` were timed by hand on its netlist with the input arrivals measured at the `bt_bank_pipe` outputs (1,038.4 ps for `sram_line`, 1,242.7 ps for `sram_uncorrectable`, 107 to 135 ps for the P4 registers), which gives +416.3 ps, from `sram_uncorrectable` into the refetch queue. The same check on the `bt_bank_reports` netlist, with `sram_error` arriving at 1,444.9 ps, gives +153.1 ps into the error-report queue and -185.3 ps to the ECC event counts on the `events` port (4 cells), which `bt_regs` registers on the far side of the block, with 30% of the period left for that wire. `bt_pwr` and `bt_bank_activity` have no unit figure. Hold before clock-tree synthesis is negative in `bt_axi` (-42.2 ps), `bt_bank_arrays` (-23.6 ps), `bt_bank_pipe` (-14.6 ps), `bt_bank_match` (-12.2 ps), `bt_bank_data` (-6.3 ps), `bt_place` (-5.5 ps), `bt_bank_egress` (-4.4 ps) and `bt_pwr_shadow` (-2.0 ps). In `bt_bank_pipe`, `bt_bank_data` and `bt_bank_egress` every hold violation starts at an input port, whose minimum delay is zero, and the worst hold slack between two registers is +16.8, +37.2 and +37.3 ps.
- Cells. The tag-shadow check bits now sit in macros, which took `bt_pwr_shadow` from 158,372 to 73,770 cells in unit synthesis (`make synth-flow SYNTH_TOP=bt_pwr_shadow`), about 338,000 fewer in the block. The MRAM controller keeps its write-queue lines and read slots in register-file RAMs, which took it from 343,959 to 161,975 cells per bank in unit synthesis (tree a80f3b9). With the forward copy of the queue lines it has 163,021 cells (`make synth SYNTH_TOP=bt_mramc`, tree bf81f93). On the same tree the bank pipeline (`bt_bank_pipe`) has 208,496 cells and the data side (`bt_bank_data`) 214,575, of which 113,940 are the egress streams. These three parts alone come to 586,092 cells per bank. The full-size `make synth` of 78afa8f gives 3,017,011 cells for the block (601,035 per bank, 2,404,140 for the four banks, and 20,712 tile buffers in all), against the budget of 2,000,000. The budget is missed after two full-size rounds of cuts (4,006,693 cells on 9020177, then 3,002,102 on bf81f93), and the mends since then did not change the count much, and the largest parts left are the egress streams (113,940 per bank), the MSHR and eviction buffers (90,769), the MRAM stand-in tiling (89,880), the P3 decision (70,136), the bank arrays (56,900) and `bt_ingress` (226,447).
- Layout. `make pnr` does not pass. Of the 29 runs of `syn/pnr/units.txt`, eight pass with setup and hold checked at both corners and no unclocked register or unconstrained endpoint (`bt_maint`, `bt_l2_glue`, `bt_pwr_glue`, `bt_bank_glue`, `bt_bank_activity`, `bt_bank_refetch`, `bt_bank_data_glue` and `bt_bank_reports`), and 13 have no result, because a run of a few tens of thousands of cells took one to two and a half hours next to the other work of the machine. `bt_bank_select` (20,277 port bits) and `bt_bank_migrate` (4,712) stop in pin placement at their 40% utilization, and `bt_bank_select` needs narrower ports or a split, because a die sized by its pins would be larger than the one whose router was stopped at 23.2 GB. `bt_bank_place` fails setup at WC by -55.5 ps from `read_index` through the read multiplexer of its flip-flop decision array, which `syn/pnr/boundary.py` gives the input budget of a port that ends at a register, and the same wrong class can apply to any port that addresses a small array kept in flip-flops. `bt_bank_replay` fails hold in clock tree synthesis on the write data pins of its request RAM, which take `insert_req` from the port with no logic, and the repair reaches the flow's buffer limit at -9.4 ps against its 20 ps margin. The detailed routers of `bt_bank_pipe_glue` and `bt_bank_match`, whose dies are sized by about 6,000 pins, grew to 23.2 GB and 8.1 GB early in their first iteration and were stopped, for a reason we have not found. `bt_bank_match` also fails setup by about -570 ps after global routing, on the path from `lookup_valid` to the `step_busy` register and on paths from `p1_pass` and `lookup_tag`. `bt_axi` was stopped in detailed routing (after global routing it had 42,149 cells, 12 macros, 43.3% utilization and flow estimates of +38.1 ps setup and +20.0 ps hold). `bt_regs` was timed from the clock port, checked at two corners only, and needs a rerun with the leaf reference and the four corner checks, and timed that way after its clock tree synthesis, before any repair, it has -89.8 ps setup at WC. Six runs are above the 60,000 cells a run may have: `bt_ingress` (226,643 cells in unit synthesis), `bt_bank_arrays` (116,574 at 16 sets, as synthesized by its run), `bt_bank_egress` (113,940), `bt_mshr` (90,632), `bt_mramc` (89,003 at 16 sets) and `bt_bank_decision` (74,947), all at the size their run uses. Each needs a split in the RTL before it can be laid out. The port budgets do not include the skew of a gated bank clock (about 100 ps in `bt_l2_glue`), and a path that crosses a unit through logic alone can be over budget when both neighbours also take half the period, both of which need a check on the assembled block. OpenSTA warns that some XOR, XNOR and half-adder arcs of the fast-corner Liberty files have no match in the slow-corner files, and we have not checked how those arcs are timed. `syn/pnr/coverage.py` counts a module as laid out in a glue run even when `syn/pnr/glue.tcl` cannot black-box one of that run's parts, as happened to the bank glue before `bt_bank_activity` became a run, so a passing coverage check does not show that every glue run can start. The outputs of `bt_l2_glue` that carry a gated bank clock take no output delay and are not counted as unconstrained endpoints, because the banks' own runs time that clock, and the assembled path from the gate to a bank register has not been timed. Two layout runs beside each other and the synthesis reached about 6 GB each (`bt_pwr_glue` 6.0 GB, `bt_bank_reports` 5.7 GB), more than their earlier runs, and we have not looked for the cause.
- The gate-level test (`make gate`) has no result on the whole of `bt_l2`. Its 16-set netlist now synthesizes (1 hour 11 minutes, 3,165,791 cells), and the reset X check passes on five unit netlists and on one bank of the block netlist (`make gate-bank`) and fails on their planted X, but the Icarus compiler was stopped for lack of memory at 15.6 GB and at 10.1 GB on the block, which needs about 28 GB by the figures of one bank, and `top_flows_small` against the netlist, estimated at 28 GB in Verilator, was not started (Gate-level test).
- Long runs. `make regress` passes whole on this tree (Measured results). A patrol scrub that read a line before a dirty back-invalidation answer wrote it no longer rewrites its older copy (`bank_race_scrub_backinv`), and `top_regress_small_s401` and `top_stress_hotset_small_s322` pass. The 1,024-set runs keep their pool and streams to 16 sets per bank and make one flush all under traffic, near the end, so most of their sets see only that flush, and their prefetch streams leave their page every 16 lines, which cut the prefetches sent from about 9,000 to 4,890 to 6,270 per run (`doc/verification.rst`, "Stress tests").
- Older copies of a line. The copy checker (`bt_bank_copy_checker`, bound in every bank and top test) now checks every data write into a way against the MSHR and migration buffers and the latest line of each MRAM row, but not the order of the eviction entries' memory writes, and the refetch entry writes no way, so nothing checks it. Each of its assertions now fires against a planted fault, seven of them through rows M46 to M52 of `dv/mutants.tsv`, but `a_migrate_copy_known` and `a_mram_retire_current` only in the same cycle as another assertion (`doc/verification.rst`, "Checker rows of the mutant table"). Thirteen of the fifteen pairs of the table in `doc/architecture.rst` ("Older copies of a line") that had no test now have one (`bank_copies_*`). The scrub read against a retirement of its way and the refetch entry against a store that dirties its line have none, because the bank's ports give no way to order those races, and some rows are covered only for part of their changes, as the table marks.
- Poison. Answers, completions and MRAM eviction entries take the way's stored poison bit as well as the line's check (`bank_poison_hit`, `bank_p5_demote_error`). A ReadShared of a poisoned line that is being demoted waits for the demotion's commit and is answered from MRAM with poison (`bank_poison_demote_read`, which fails on mutant M53). The test covers a dirty SRAM line poisoned by a double-bit error and one core's read, not a line poisoned by an RRESP error. A core's CleanShared or CleanInvalid of a poisoned dirty line wrote it to memory with `m_axi_wuser` low, because its eviction entry took the request's poison bit rather than the way's. It now takes the way's bit, with and without a snoop first (`bank_clean_poison`, `top_probe_poison_small`).
- A clean-invalidate by address of a line that a waiting MSHR holds is taken ahead of core requests and is refused again and again until memory answers the MSHR. In a probe with the memory read held for 300 cycles, P0 took 60 passes, all of them that step, and the requests of two cores for the same set waited at their queue heads the whole time (seen on a copy; `bank_read_evict` sends that operation last).
- The BCH decoder's input checker allows one idle cycle after a refused word, because the MRAM read slots park a refused array return in their row RAM and offer it again from its port two cycles later (`a_input_held`). The decoder loses a cycle there.
- A swap started with a line in M, planted in the pipeline model, is not found by it, because every write or snooping read of a line in a swap waits for the swap anyway. The error reporting treats a swap's MRAM read as a demand read, so a corrected error on it asks for a scrub, which then skips the busy way.
- A core's request port stops accepting when both of its request slots wait for credits.
- In the predictor, events to different entries of one parity in one slice train at half rate (one event every two cycles), and a PRED_INDEX write pauses event issue for a few cycles.
- With an L1 that evicts as it streams, every line read costs four data beats and the one-beat Ack of an Evict on the core's response channel, so data can fill at most 80% of its cycles. `top_bandwidth_hits` therefore applies the 90% target to the whole response channel, and `top_bandwidth_hits_data` applies it to data beats with an L1 that holds every streamed line.
- One array per bank above 4,096 bits stays in flip-flops because several consumers read it in the same cycle: the egress entries (9,040 bits). The ingress staging of each core (4,520 bits) stays in flip-flops because four banks can write it in one cycle. `doc/architecture.rst` gives the reasons. The input queues, the replay requests and the MRAM write-queue lines and read slots are in register-file RAMs.
- The synthesis views of the RAM wrappers run beside their models in `ramsyn`, which leaves three differences the design does not rely on: a same-row read and write of a `bt_ram_1r1w` register-file view is not defined by the macro (the input queue, replay and MRAM controller RAMs never read and write one row in the same cycle, which their checkers assert), the MRAM stand-in ties verify-fail low, and a reset that cuts a stand-in write short leaves its row unwritten where the model damages the written words.
- If both validity records of a bank become unreadable, the checkpoint sequence number restarts from zero, which a second, independent fault could turn into a stale restore (`doc/architecture.rst`, Power).
- The Murphi models are cut down as `doc/protocol_models.rst` describes: one outstanding request per core in the message model; one set, two lines and one migration buffer in the pipeline model, with one write-queue entry in its runs with migration. The scrub against dirty back-invalidation answers runs with two requesters, but the model returns MRAM reads as of their service, so it shows that race for the SRAM way only, and the two-requester back-invalidation run leaves out dirty answers, because its liveness check did not finish within five minutes with them. `make model` has not run whole on these models.
- A name declared in an included bank test file can still hide one of the names `tb_bank` imports from its package without a build error. Verilator `-Wall` and slang report it, but `make lint` lints only the shipped build. The memory model's controls are written with the package name and can no longer be hidden.
- The specification gives no order among one core's snoop answers, and the late-snoop L1 model matches answers to snoops by ID and may answer out of order.
- A tag-row write of the power sequencer rewrites the 12 MRAM tags of a set and sends no eviction event for a valid line it replaces. The sequencer writes tag rows only during a restore, when the ways hold nothing, and no check stops a write that would replace valid lines.
- A line restored from a checkpoint has signature index 0 and its reused bit clear, because the checkpoint holds neither (`doc/architecture.rst`, Power). Every restored line that later leaves the L2 without a hit therefore raises the dead counter of entry 0, the signature of core 0 for the PC hashes that give 0, and a restored line that is hit trains that entry too.
- In `top_move_reused_small` the event counters read at the end show 27 MRAM line writes (counter 9) where the test's own tally of its fills and WriteBacks gives 28. No check reads that total, and we have not looked into it. It may be a write still in the queue when the counters were read.
- The room P0 keeps in the predictor event queue for the eviction event of a dropped demotion is reached by no test. With that term removed from `bt_bank_select` in a copy, `bank_stalls`, `bank_evict_demote_drop`, `bank_p5_demote_error` and two random bank tests still pass, because no test drops a demotion while the queue is nearly full. `a_event_room` of `bt_bank_place_checker` fires on a copy whose P0 keeps only one free entry (`bank_stalls`), so an overflow would be reported.
- The pipeline model keeps a pass that lacks an MSHR, eviction entry, back-invalidation entry or victim awake in its slot, while the bank puts it to sleep in the replay buffer until a release that can end the wait. The model's liveness check therefore does not cover those waits, which is how a WriteBack whose only usable SRAM way a swap held could wait for an unrelated MSHR (now `bank_wake_*`, `top_replay_wake_small`). The snoop-filter form of that wait (no free filter entry while migrations hold some) has no test, because two migration buffers hold at most four of the eight entries of a filter set, so MSHRs hold the rest and their releases end the wait.
- The top-level predictor comparison (`top_place_*`) trains the reference predictor with the events the banks send, so it checks the predictor's arithmetic, not which events the banks send. The training rules themselves are checked at the top only for the cases of `top_train_reads_small` and `top_evict_events_small`, and the eviction events of retirement, refetch and scrub drops at bank level only (`bank_evict_*`).
- A bank stays awake while its operation queue holds an operation or `op_done` is high, and either term alone ends the flush-all hang under gating, because the gate waits at least two idle cycles. A fault that removes one of the two terms would pass every test. No gated bank test drives a power-sequencer step, so the term for a step's pending write-back is covered by reading only.
- The checkers assert the readies low in every cycle of a reset, but not the rule that valids are low from the first reset edge until initialization ends. The top-level port monitor checks that rule in every top test.
- `make format-check` reports 58 of the 230 SystemVerilog files as needing formatting with the installed Verible, which also moves aligned ports and the indentation of the included test files. The files have not been reformatted. Reformatting moves lines that rows of `dv/mutants.tsv` name, so the rows would have to move with them and the table run again.
- `tb_mramc` fails `a_write_bound` ("write still in its sub-array after 219 cycles") with two of 50 further seeds of its random traffic, on this tree and on the tree before the shorter queue-line read path alike, found with a copy of the testbench that takes a seed offset. In both cases the test forced the macro busy for 61 to 77 cycles inside the failing write attempt, and the checker keeps counting the attempt's age while the macro is held busy, against its 218-cycle limit. The listed seeds avoid it, and the testbench's random traffic does not follow `+verilator+seed`, so its listed runs cannot vary. The checker or the busy injection has not been changed, and no such test is in the lists.
- A reset asserted in the last cycles of a restore finds no valid checkpoint record and initializes the banks (`doc/interface.rst`, Wake and restore). With the MRAM model the window is three cycles before `l2_ready` would rise. The synthesis stand-in writes its row even in a cycle cut short by reset, so on a netlist the window would be four cycles.

## Builds and lists

A shipped build is a design file list plus `dv/models.f`, which stands in for the macros. Lint and elab run once for every line of `rtl/units.txt`, which has the form `<top module> <file list>`, today only `bt_l2` with `rtl/bt_l2.f`.

File lists hold one entry per line, with paths relative to the repository root: a source file, `-f <list>` to include another list, `+incdir+<dir>` or `+define+<name>`, and `//` comments. `scripts/flist.py` flattens them and keeps the first copy of a repeated file, so every unit list can include `rtl/lib.f` and the package.

Concurrent assertions sit in bound checker modules inside `` `ifndef SYNTHESIS ``, because elab defines `SYNTHESIS` and the Yosys frontend does not read SVA properties.

Every Verilator waiver is in `syn/lint_waivers.vlt` and every slang waiver in `syn/slang_waivers`, each under a comment giving its reason.

## Tests

Each line of `dv/tests.txt` has the form `<name> <file list> <top module> [plusargs]`. Lines with the same file list and top share one build, which also gets `dv/models.f`. Each test runs with `+verilator+rand+reset+2`, so registers and arrays start random, and with `+verilator+seed+1` unless the line gives another `+verilator+seed+N`. A test passes when it exits with status 0, prints `TEST PASSED`, and logs no line that starts with `%Error` or `%Fatal` or contains `Assertion failed`. A failed build fails its tests. The result table goes to `build/test/summary.txt`.

A failing test stays in the list. Its name and the reason go on a line of `dv/known_issues.txt`, and it is then reported as KNOWN-FAIL and does not fail `make test`. A listed test that passes is reported as PASS, with a note to take it off the list.

Testbenches use `bt_tb_pkg::check` and end with `bt_tb_pkg::report`, which prints `TEST PASSED` only if at least one check ran and none failed. `bt_tb_watchdog` stops a run after `MAX_CYCLES` cycles, or after `+max_cycles=N`.

## RAM and clock-gate wrappers

RAMs and clock gates are reached only through these wrappers. RAM contents have no reset.

| Wrapper | Behavior |
| --- | --- |
| `bt_ram_sp` | Single port. Read data appears the cycle after `en_i && !we_i` and holds until the next access. After a write the read data is undefined. |
| `bt_ram_1r1w` | One read and one write port. Read data appears the cycle after `rd_en_i` and holds until the next read. A read and a write of one address in one cycle return the old data. |
| `bt_clock_gate` | Latch-based gate. `clk_o` pulses in a cycle when `enable_i` or `test_enable_i` is high before the rising edge of `clk_i`. |

A bound checker asserts that an enabled RAM address is below `DEPTH`. It exists only where `DEPTH` is not a power of two, because otherwise every address is in range.
