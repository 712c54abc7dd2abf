# Buttress-L2

Buttress-L2 is a 4 MB, 16-way, four-bank shared L2 cache for a quad-core cluster, with 4 SRAM and 12 STT-MRAM ways in every set. It keeps the cores' L1 data caches coherent with MESI and a non-inclusive snoop filter, and it is written in SystemVerilog.

## Directory layout

| Path | Contents |
| --- | --- |
| `rtl/` | Synthesizable RTL, one module per file, and the `.f` file lists |
| `rtl/pkg/`, `rtl/if/` | Shared package `bt_pkg` and the unit interfaces |
| `rtl/lib/` | RAM and clock-gate wrappers with their bound checkers |
| `dv/models/` | Behavioral models of the SRAM macros and the clock-gating cell |
| `dv/lib/`, `dv/lib_tb/` | Shared testbench package and watchdog, and the wrapper testbench |
| `dv/tests/cases/`, `dv/tests/fixtures/` | Test inputs written here, and test inputs taken from elsewhere |
| `syn/` | Elaboration script and lint waivers |
| `model/` | Protocol models, run by `make model` |
| `scripts/` | Helpers called by the Makefile |
| `doc/` | Specification |

## Prerequisites

- Verilator 5.052, found first on `PATH` (we use `/usr/local/bin/verilator`)
- slang
- Yosys with the `read_slang` frontend
- Verible (`verible-verilog-format`), for `make format` only
- Python 3 and a C++ compiler with coroutine support, for the Verilator builds
- rumur (Debian package `rumur`), for `make model` only

## Make targets

Every target builds under `build/<target>/`, prints a one-line summary and exits non-zero on any failure.

| Target | Action |
| --- | --- |
| `lint` | Verilator `--lint-only -Wall` and slang `-Weverything -Werror` on each shipped build |
| `elab` | Yosys reads each shipped build with `read_slang` and fails on a latch outside the clock-gating cell, a combinational loop, or an undriven or multiply driven net |
| `test` | Builds and runs every testbench in `dv/tests.txt` |
| `ci` | `lint`, `elab` and `test` |
| `model` | Runs `model/run.sh` |
| `format` | Formats the SystemVerilog under `rtl/` and `dv/` in place |
| `format-check` | Fails if a file would change under `format` |
| `coverage`, `formal`, `mutants`, `synth`, `pnr` | Not set up yet, so they fail |

The test command is `make ci`. `.ci/run` checks the tools and runs it on all cores. Locally `JOBS` (default 4) sets the parallelism of `make test`, and `TESTS="name ..."` runs a subset.

## Builds and lists

A shipped build is a design file list plus `dv/models.f`, which stands in for the macros. While `rtl/top/bt_l2.sv` does not exist, lint and elab run once for every line of `rtl/units.txt`, which has the form `<top module> <file list>`. When the top exists, they run on `bt_l2` with `rtl/bt_l2.f` instead, and `UNITS=rtl/units.txt` brings back the unit lines.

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
