# herd-tam

herd-tam is an IEEE P1500 core test wrapper and a time-shared test engine for
an ASIC built from many identical tiles, in synthesizable SystemVerilog for
sky130hd at 50 MHz. Identical tiles share one pattern fetch and one checker:
the engine fetches one 32-bit record per beat, broadcasts its stimulus to
every tile over a parallel TAM, serves one tile slot a clock round-robin,
checks that tile's response word under mask and keeps a diagnosis context per
tile.

## Release

This is release 1.0 (file `VERSION`; the engine's ID register reads
0x48540100, major 1, minor 0): the engine and the wrapper. The project grows
by companion blocks for the same chip, each its own top, file list, chapter
of the specification, tests and flow settings, usable alone and tested at
chip level with the engine and the wrappers; a companion changes neither the
engine nor the wrapper.

| top | file list | chapter | role |
|---|---|---|---|
| `herd_tam_wrapper` | `rtl/wrapper.f` | `doc/spec.rst` | release 1.0, one per tile: WIR, WBY, a boundary register of input and output cells with per-port exclusion and safe values, WSI/WSO with its WSC, WPI/WPO |
| `herd_tam_engine` | `rtl/engine.f` | `doc/spec.rst` | release 1.0, one per chip: Wishbone B4 pipelined control slave and pattern-fetch master, round-robin slot sequencer, shared checker with a diagnosis context per tile, serial controller |
| `herd_tam_tap` | `rtl/tap.f` | `doc/spec_tap.rst` | companion: IEEE 1149.1 TAP that hands the WSC to the package pins, with a pad boundary-scan port and Wishbone control access |
| `herd_tam_prpg` | `rtl/prpg.f` | `doc/spec_prpg.rst` | companion: LFSR and phase-shifter pattern source in series on the TAM |
| `herd_tam_misr` | `rtl/misr.f` | `doc/spec_misr.rst` | companion: time-shared MISR response compactor on the TAM's return path, golden compare and majority vote |

Features of release 1.0:

- Wrapper: NORMAL, BYPASS (and every undefined opcode), INTEST, EXTEST and
  ISOLATE; per-port exclusion and safe values; WBR in TAM_W segments for
  parallel access, concatenated for serial access; WIR capture reads the
  instruction back; glitch-free mode change: every functional mux sees at
  most one select flop change per edge (break before make through one
  transit clock); a fixed, specified priority of simultaneous strobes.
- Engine: N_TILES 4 to 64, TAM_W 1 to 8, CHAIN_LEN, TAM_LATENCY 0 to 3;
  inward and outward runs; a fixed prefill window, so the run time does not
  depend on the read latency within its bound; four-record prefetch; stall,
  abort (fetch ERR, fetch timeout, software) and their status; diagnosis
  context per tile (sticky fail, first failing pattern, beat and mask,
  saturating fail count, fail union) with a one-update-a-clock
  read-modify-write and no slot hazard; fail walk (FAIL_SKIP); stop on fail
  for go/no-go binning; serial controller (broadcast WIR load, raw scans,
  wrapper reset, external WSC select); sticky errors, interrupt, run and
  stall counters.

## Layout

| folder | contents |
|---|---|
| `rtl/` | the RTL, one module per file; `rtl/<top>.f` lists each top's files |
| `sva/` | bound assertion checkers and cover modules (Verilator runs only) and their file lists |
| `formal/` | SymbiYosys task file and the formal harnesses (`make formal`) |
| `tb/` | testbenches and their parts (tile model, Wishbone memory and host, TAM pipe, cascade wires, TAP pin driver, netlist benches) |
| `model/` | reference models, Python 3 standard library, written from the specification |
| `tests/` | the runner `run.py`, the test manifests `*.tests`, the coverage report `coverage.py` with its waivers `coverage.waive`, the mutant table `mutants.tsv` and its runner `mutants.py` |
| `tests/cases/` | test inputs the project writes itself |
| `tests/fixtures/` | test inputs taken from elsewhere (none so far, so the folder is absent) |
| `doc/` | the specification (`spec.rst` and one chapter per companion) and the test plan (`testplan.rst` and its sections `tp_*.rst`), reStructuredText |
| `lint/` | Verilator and slang waivers, each with its reason |
| `elab/` | the Yosys elaboration check |
| `flow/` | OpenROAD flow settings and timing constraints of each top (`make pnr`) |
| `.ci/` | the continuous-integration entry point |

Everything a target produces goes to `build/`, which git ignores.

## Requirements

- Verilator 5.052 (`verilator_coverage` for `make coverage`)
- Icarus Verilog 13 (`iverilog -g2012`, `vvp`)
- slang 11
- Verible (`verible-verilog-format`)
- Yosys 0.69 with the built-in `read_slang` front end; SymbiYosys (`sby`,
  `yosys-smtbmc`) with yices for `make formal`
- Python 3.11 or newer (standard library; docutils for the document check)
- GNU Make 4
- For `make pnr` and `make netlist` only: the OpenROAD flow (`FLOW_HOME`, its
  `flow` folder) and the sky130A kit (`PDK_ROOT`)

## Test command

```
make ci
```

runs lint, elab, formal, coverage and mutants, then every test, and closes
with one line `N passed, N failed` (each of the five steps counts as one
check). On a clean clone with an empty HOME, `bash .ci/run` pinned to 2
cores (`taskset -c 2,3`, other work on the machine's other cores) printed
`259 passed, 0 failed` after 29.3 minutes: lint 7 s, elab 2 s, formal 6 s,
coverage 735 s, mutants 192 s, test about 820 s. On 8 cores, unpinned, it
printed `259 passed, 0 failed` after 10.1 minutes (coverage 256 s, mutants
77 s) and left 608 MB in `build/`. Continuous
integration runs `bash .ci/run`, which installs docutils if it is missing,
checks that every tool above is on PATH and that `build/` has 3 GB free, and
then runs `make ci`.

## Make targets

| target | what it does |
|---|---|
| `make help` | lists the targets |
| `make lint` | `verilator --lint-only -Wall` (waivers in `lint/verilator.vlt`) and slang (`lint/slang.flags`) on every top at several parameter sets (the `<top>_LINT_SETS` of the Makefile); `verible-verilog-format --verify` on every file of `rtl/`, `sva/`, `tb/`, `formal/`; docutils on `doc/*.rst` with warnings as errors |
| `make elab` | Yosys `read_slang` of every top at its `<top>_ELAB_SETS`, then `check -assert` and explicit checks: it fails on any latch, combinational loop, undriven bit or multiply driven net |
| `make test` | `python3 tests/run.py`: every test of `tests/*.tests` on both simulators; `TEST_ARGS` passes options (`-k NAME`, `--sim verilator`, `-j N`, `--list`) |
| `make formal` | every task of `formal/herd_tam.sby`, unbounded (k-induction); one line per property: name, unit, parameters, engine, PASS or FAIL; anything but PASS fails |
| `make coverage` | the engine's and the wrapper's unit and top-level tests on Verilator with line and user coverage, merged with `verilator_coverage`; lines and branches per top, every cover point by name and count, waivers from `tests/coverage.waive`; report in `build/coverage/` |
| `make mutants` | each one-line fault of `tests/mutants.tsv` on a copy of the tree in `build/mutants/<id>/`, run against its test; one line per mutant and a total |
| `make ci` | all of the above in one run |
| `make clean` | removes the outputs of the targets above |
| `make pnr` | OpenROAD flow of each top of `PNR_TOPS` (wrapper, engine, tap, prpg, misr, engine64), sky130hd, 50 MHz, slow and fast corners, in `build/pnr/<top>/`; needs `FLOW_HOME` and `PDK_ROOT`; fails on negative setup or hold slack or a router DRC violation; not part of `make ci` |
| `make netlist` | the flow's synthesis of the engine and of the wrapper at the top-level bench's parameters (`flow/wrapper_chip`), then Icarus with the kit's cell models; not part of `make ci` |

## Tests

A manifest line is one test, shell-like `key=value` tokens, `#` comments:
`name=` (unique, `[a-z0-9_]`), `top=` (testbench module), `src=` (files or
`.f` lists, comma separated), `vsrc=` (Verilator-only sources), `param=`
(`N=V,...`), `plus=` (`k=v,...`), `sims=both|verilator|icarus`, `pre="..."`
(run in the repository root before the simulation; `{rundir}` is the test's
run folder), `timeout=` (seconds, default 300) and `xfail=<reason>` (a known
failing test, listed under Known issues). A line that does not parse is a
failure.

For each test and simulator the runner builds once per top, sources and
parameters (Verilator with `--cc --exe --main --timing --assert`, implicit nets and
elaboration `$fatal` as errors, random initial state `--x-initial unique
--x-assign unique`; Icarus with `-g2012`; `-DSIM`, include folders `rtl` and
`tb`), runs the `pre` command, then the simulation from the repository root
with `+rundir=<run folder>` and `+seed=<n>` (Verilator adds
`+verilator+rand+reset+2 +verilator+seed+<n>`). A run passes when it exits 0,
prints a line starting `TEST PASSED` and prints no line containing
`TEST FAILED`, `%Error`, `%Fatal`, `Assertion failed`, `ERROR:` or `FATAL:`.
Logs are in `build/run/<simulator>/<test>/log.txt`. The runner prints every
`FIGURE:` line of the logs. A known failing test that fails is reported but
not counted; one that passes counts as a failure until it leaves the known
issues.

Builds on few cores: the runner starts as many jobs as the CPUs it may use,
the longest build-and-run chains first (durations of earlier runs in
`build/sim/times.json`). A Verilator build keeps only its executable and is
reused while its key (tool versions, flags, top, parameters, every source by
content) and every file Verilator read are unchanged; the engine's and the
wrapper's tests (the manifests `make coverage` measures) are always built
with line and user coverage, so `make coverage` and `make test` run the same
executables (the counters change no behaviour; `make test` runs them from
random initial state, `make coverage` from zeros). The Verilator runtime
objects are compiled once per flag set (`build/sim/verilator-runtime/`), and
a model's precompiled header once where its fast and slow compile commands
are the same.

The test plan (`doc/testplan.rst`) lists what each test checks.

## Targets

The requirements' targets and what was measured on the latest run, with the
make target that measured it (both simulators agree; each test prints its
`FIGURE:` lines):

| target | requirement | measured |
|---|---|---|
| no lost slot while read latency <= N_TILES - 2 | 0 stall cycles | `make test`: 0 at latency 1, 14 and with random STALL inside the bound, N_TILES = 16 (`top_runtime`); 0 at latency 2, N_TILES = 4, also with STALL bursts of 8 clocks (`top_corner_n4`); 0 at latency 62, N_TILES = 64, with random STALL after record 0 and with 160-clock STALL bursts (`top_n64`); beyond the bound the stalls are counted and the run time grows by exactly that count |
| inward run time | N_TILES x PAT_COUNT x (L + 1) + C, C = N_TILES + TAM_LATENCY + 3 (specification, Timing) | `make test`: equal to the clock at every latency within the bound, START accept to end, and RUN_CYCLES equal (`top_runtime`, `top_corner_n4`, `top_corner_w3`, `top_n64`, `engine_seq`) |
| seeded tile faults reported on the right tile, pattern, beat and mask | >= 95 % of 200 | `make test`: 100.0 % (200 of 200) at N_TILES = 16, TAM_W = 8 (`top_campaign`) and at N_TILES = 4, TAM_W = 3 (`top_campaign_w3`); 40 of 40 faulty tiles of a 64-tile run (`top_n64`) |
| stuck or swapped cascade wire located to the right tile pair | every one | `make test`: 19 of 19 at N_TILES = 16 (`top_outward`), 13 of 13 at N_TILES = 4, TAM_W = 3 (`top_outward_w3`), two faults at once with inactive tiles 12 of 12 and 10 of 10 (`top_outward_multi`, `_w3`), serially through the engine 4 of 4 each (`top_extest_serial`, `_w3`) |
| 50 MHz on sky130hd, slow and fast corners | no negative setup or hold slack, every net routed, no router DRC violation | `make pnr`, see the table below |
| coverage of the engine's and the wrapper's RTL | >= 90 % of lines and of branches per top, every cover point hit | `make coverage`: engine 100.0 % of lines (675 of 675) and of branches (335 of 335), wrapper 100.0 % of lines (117 of 117) and of branches (74 of 74), with the 8 unreachable points of `tests/coverage.waive` excluded (defaults of full case statements, an arm of the WIR's select function no caller reaches, elaboration-only functions), each with its reason; 677 cover points, every one hit (counts in the target's output) |
| proofs | each property proved, unbounded | `make formal`: 16 of 16 tasks PASS, unbounded (the engine's by k-induction with smtbmc and yices, the wrapper's by PDR with abc): one visit a tile in every window of N_TILES issues (`herd_tam_seq`, N_TILES 4, 5, 16, 64); no slot and no WPC strobe in a hold for a missing record (`herd_tam_seq` with `herd_tam_tam_port`, TAM_LATENCY 0 and 3); no context read of a tile with a write pending (sequencer, TAM port and checker, N_TILES 4 and 64, TAM_LATENCY 0 and 3); NORMAL transparent, ISOLATE at its safe values and break-before-make (`herd_tam_wrapper` at the default and at an odd set with excluded bits); each property also runs as concurrent SVA in the bound checkers |
| mutants | 30 one-line faults, each caught or proved equivalent, at most two waived | `make mutants`: 30 of 30 killed (15 in control logic, 15 in datapath), no survivor, none waived, none replaced for a build error; 25 were killed by the suite before, the other 5 by the two tests written for them (`tests/unit_mut.tests`) |

Layout (`make pnr`, sky130hd, 50 MHz, slow corner ss 100 C 1.60 V, fast
corner ff -40 C 1.95 V; every net routed, 0 router DRC violations in each;
each layout is of the RTL on main). `make pnr` checks the worst setup and
hold slack over both corners from the flow's metrics; the per-corner figures
were read with OpenSTA from each final database, by hand (not a make
target). Cells after layout: wrapper 492, engine 9,769, engine at 64 tiles
23,958 (5,590 flops), TAP 1,132, PRPG 2,249, MISR 5,946.

| top | parameters | worst setup slack (slow / fast) | worst hold slack (slow / fast) |
|---|---|---|---|
| `herd_tam_wrapper` | defaults | +9.77 / +11.26 ns | +0.25 / +0.10 ns |
| `herd_tam_engine` | defaults (N_TILES = 16) | +8.52 / +11.43 ns | +0.48 / +0.13 ns |
| `herd_tam_engine` | N_TILES = 64 (`flow/engine64`) | +8.42 / +11.43 ns | +0.38 / +0.15 ns |
| `herd_tam_tap` | defaults (IR_W = 4) | +12.47 / +15.02 ns | +0.44 / +0.14 ns |
| `herd_tam_prpg` | defaults | +9.56 / +14.19 ns | +0.46 / +0.15 ns |
| `herd_tam_misr` | defaults | +7.59 / +13.49 ns | +0.41 / +0.15 ns |

Netlist checks (`make netlist`, run once on the release RTL): the flow's
synthesis of the engine (6,360 cells) and of the wrapper at the top-level
bench's parameters (320 cells); in Icarus with the kit's cell models,
started from X with no initial values, every output of both tops is known
after reset and the engine's first inward run is correct; `top_inward`
passes with the engine netlist and the wrapper netlists around the
behavioural tiles.

## herd_tam_tap: IEEE 1149.1 TAP to the package pins

A companion top, usable alone: an IEEE 1149.1 test access port that brings
the wrappers' serial port to the package pins, gives the chip's pad
boundary-scan register its TAP-side controls and lets a tester program and
run the engine from the pins through a Wishbone bridge, with no processor.
Chapter `doc/spec_tap.rst`, file list `rtl/tap.f`, bound checker
`sva/tap_sva.f`, flow settings `flow/tap/`.

- Pins TCK, TMS, TDI, TDO with its output enable, TRST_N, oversampled on
  `clk` through the synchroniser wrapper; TCK at most clk / 4, each phase at
  least two clk periods (12.5 MHz at 50 MHz), a figure of the chapter.
- The 16-state controller; Test-Logic-Reset by `rst_n`, TRST_N or five TCKs
  with TMS high. IR of `IR_W` bits (3 to 8, default 4), capture 0...01;
  IDCODE after reset; BYPASS all ones and every undefined opcode.
- SAMPLE/PRELOAD and EXTEST drive an external pad-register port.
- WIR_SCAN and WDR_SCAN put the wrapper daisy chain between TDI and TDO: one
  CaptureWR clock per Capture-DR, one ShiftWR clock per shifting TCK edge,
  one UpdateWR clock per Update-DR; WRSTN low in Test-Logic-Reset.
- CTL_ACCESS: single Wishbone B4 pipelined transfers on the TAP's own master,
  with status (done, ACK, ERR, no response within 256 clocks, busy, refused
  while busy, short scan); a request issues only after at least 46 shifting
  steps since Capture-DR, so a short scan never sends captured status bits
  as a request, while the longer scans of a board chain keep the last 46.

Tests (`make test`, `tests/tap.tests`, 14 tests on both simulators):
`tap_unit*` compare every output and the controller state with a
clock-accurate model of the chapter at every clock (every transition, each
reset route, capture values, the chapter's scan example on the WSC and the
pad port, every bridge case, resets in shifts, TCK at the limit, at random
slower phases and beyond the limit, the bridge's edge cases, short, full
and padded CTL_ACCESS scans, a narrow TMS/TDI window and TDO read at the
rising edge); `tap_chip`, `tap_chip_n4` run the
engine and the wrappers from the pins only (WIR load and readback through
WIR_SCAN, an inward run programmed and read out through CTL_ACCESS against
the model, TRST_N in a WIR scan, then a second correct run); `tap_alone`
drives a chain of wrappers with no engine.

## herd_tam_prpg: LFSR and phase-shifter pattern source

A companion top, usable alone: in series on the TAM's forward path between
the engine and the wrappers, one registered stage that forwards the engine's
TAM while idle (the engine's TAM_LATENCY counts it) and, when started,
drives the inward beat protocol itself with stimulus from a PRPG_W-bit LFSR
(16, 24 or 32 bits, primitive polynomials from the chapter's table) and a
phase shifter (each lane the XOR of three stages; lanes separated by at least
7,669, 1,715,833 and 526,836,568 beats at the three widths). Run time
N_TILES x PAT_COUNT x (SHIFT_BEATS + 1) + 2 clocks from the START accept
(`make test`: every PRPG run equals it, for example 1,586 clocks at
N_TILES = 16 in `prpg_chip`); an engine inward run through the PRPG's stage
takes the engine's exact run time with the stage counted in TAM_LATENCY
(2,132 clocks in `prpg_chip`). A START while an engine
strobe or the engine-busy input is high is refused; an engine strobe during a
PRPG run is dropped and flagged. Chapter `doc/spec_prpg.rst`, file list
`rtl/prpg.f`, bound checker `sva/prpg_sva.f`, flow settings `flow/prpg/`.

Tests (`make test`, `tests/prpg.tests`, 26 tests on both simulators): the
model (`model/herd_tam_prpg_model.py --check`) proves the chapter's
polynomial, phase and separation tables; unit tests compare the TAM outputs
clock by clock with the model at N_TILES 4, 5, 16 and 64 and TAM_W 1, 3 and
8, a full 65,535-beat period at PRPG_W = 16, forwarding bit for bit under
random engine traffic, the hand-over, every bad register input, aborts at 14
points and resets in shift beats, START at and after a run's end edge,
byte enables and CYC/STB qualification of every register, resets at the
START's accept edge and in an abort pulse; the bound checker keeps a run
model of its own (mask, beats, patterns latched at the start pulse) and
checks every strobe and WPI change against it; chip level (`prpg_chip*`), an engine
inward run through the stage with the exact run time, a PRPG run in INTEST
whose stimulus reaches every wrapper exactly as the model says and leaves
every tile's scan cells in the model's state, then a correct engine run.

## herd_tam_misr: time-shared MISR response compactor

A companion top, usable alone: in parallel on the TAM's return path, it taps
every tile's WPC strobes and WPO as delivered to the wrappers (from the
engine or from `herd_tam_prpg`), with a latency-alignment parameter
(`MISR_LATENCY`, 0 to 3), and adds nothing to the TAM. One SIG_W-bit
signature per tile (16, 24 or 32 bits, primitive polynomials from the
chapter's table), updated on every shift slot while armed, all in one
signature RAM (at most 2,048 bits) with one read-modify-write a clock and no
slot hazard; lane mask, tile mask and seed (set at ARM in one clock). Ends by
STOP or a programmed count of shift slots; then a golden compare (fail map)
and a two-pass majority vote (majority value, count, outlier map, "no
majority"), together `2 x N_TILES + 1` clocks. Chapter `doc/spec_misr.rst`,
file list `rtl/misr.f`, bound checker `sva/misr_sva.f`, flow settings
`flow/misr/`.

Tests (`make test`, `tests/misr.tests`, 34 tests on both simulators): a
clock-by-clock model of the chapter (`model/herd_tam_misr_model.py`, whose
`--check` also proves the polynomial table and the chapter's examples)
against every output in every clock: signatures at each width with random
WPO in every clock and random slot order, lane and tile masks, the
read-modify-write at N_TILES = 4 and latency 3, the sweeps with 0, 1,
several, half and half-plus-one outliers and no majority, every bad input,
resets in compaction, in the drain and in each sweep, requests with STB
and no CYC or CYC and no STB, STOP at the ARM's command edge and after, and
every WPO bit the model does not sample driven X in Icarus. Field self-test at chip
level (`misr_chip*`) with the PRPG and with the engine driving wrappers in
INTEST around the behavioural tiles with seeded stuck faults: every fault
the model calls observable located as an outlier failing the golden compare,
no fault-free tile flagged; `make test` measured 100 % located at 4, 16 and
64 tiles (for example 21 of 21 with the PRPG at 64 tiles, the model counting
1 unobservable fault), and the compaction of an engine inward run matches
the model.

## Known issues

Every test registered in `tests/*.tests` passes on both simulators; none is
marked `xfail`. What is not built, not run or not covered:

Release 1.0 (engine and wrapper):

- The proofs, coverage figures and mutants cover the engine and the wrapper
  only; the companion blocks are not in `make formal`, `make coverage` or
  `make mutants` yet (their tests and bound checkers run in `make test`).
  A line and branch measurement of each companion's tests, run by hand and
  not by a make target, left only unreachable case defaults (and the MISR
  RAM wrapper's read-enable else arm, whose enable is tied high) unhit;
  one-line faults tried by hand on copies found the test gaps closed since.
- CI on 2 cores takes 29 minutes against the half-hour aim, and lint, elab
  and test there take about 14 minutes against their ten-minute aim; the
  engine sequencer's unit bench (six parameter sets, about 140 s of CPU a
  build) and the Icarus runs are the largest shares.
- `make pnr` was run once for each top on the RTL on main. Hold slack at
  the fast corner is 0.10 to 0.15 ns on every top, at or just above the
  flow's 0.1 ns repair margin.
- No DRC or LVS beyond the router's own check, no gate-level timing
  simulation; `make netlist` runs one top-level test (`top_inward`) and an X
  check of one wrapper and the engine on the synthesized (not the routed)
  netlists, in Icarus only.
- The fetch ignores a late ACK only while nothing is outstanding: a pattern
  slave that still answers after CYC falls (which Wishbone B4 forbids and
  the specification excludes) could hand a stale record to a run started
  right after an abort.
- The top-level runs with STALL after record 0 expect 0 lost slots with no
  bound on a request's STALL clocks, beyond the specification's figure
  (each request's STALL clocks plus read latency at most N_TILES - 2): the
  bursts of 8 and 160 clocks in `top_corner_n4` and `top_n64` and the 50 %
  STALL at latency 62 in `top_n64` hold requests past the figure, and the
  random STALL runs (`top_runtime`, `top_corner_n4`, `top_corner_w3`,
  `top_n64`) may. The bursts rely on the master requesting as soon as the
  prefetch FIFO has room, so that three records are buffered or
  outstanding ahead of the held request, which the specification does not
  state; the random runs' 0 rests on the draws of their fixed seeds.
- A fetch timeout at or after the stop edge S of a stopped run is checked
  in the engine's unit test (`engine_seq*`) only, not at the top level (the
  top-level bench cannot place a timeout at an exact edge). A stop at a
  stalled issue edge, stalls between the failing slot and S, SOFT_RESET and
  pin reset in the drain and fetch ERRs at S - 1, S and S + 1 are checked at
  both levels (`top_stop_drain*`), on the assumption that the fetch requests
  as soon as the prefetch FIFO has room.
- WPO in BYPASS is checked at the top level at TAM_W 8 and 3, TAM_LATENCY 0,
  1 and 2 (`top_modes*`); the top-level model marks the bypass register
  unknown after WRSTN, so WRSTN's keeping it (specified, and checked in the
  wrapper unit test) is not checked through the engine's soft reset.
- `top_saturation` now checks FAIL_SKIP = 0xFFFF on the saturated tile; the
  first-fail fields of a saturated tile with FAIL_SKIP = 0 are checked in
  the checker's unit test only (`engine_checker_n4_sat`).
- The engine chapter's clauses below were compared with the RTL only by
  simulation runs outside the suite, in Icarus and Verilator; no committed
  test checks them:
  - at N_TILES 16 (DIAG_INDEX also at 4, 5 and 12; the ABORT against ERR
    edges in Icarus only): reads accepted at E0 + 1 (the last run's maps,
    counters and FAIL_ADDR) and RUN_CYCLES edge by edge; a
    write-one-to-clear at the edge that sets FETCH_ERR, FETCH_TIMEOUT or
    IRQ_STATUS.DONE; DIAG_INDEX at or above N_TILES; FAIL_ADDR of a timeout
    with a stalled request presented; several CTRL bits in one write and an
    ABORT write against a fetch ERR at the edges around it; WSC_SEL's
    switching edge; SER_DIN written during a command; SER_DOUT cleared by
    OP 0 and 2, read during a scan and after a SOFT_RESET; the WSC action of
    a serial command in the clock after a SOFT_RESET accept;
  - at N_TILES 4, 16 and 64: the accept edge at which START_BUSY,
    START_CONFIG, SER_REFUSED and WSC_SEL_REFUSED are set; FAIL_ADDR set one
    edge before FETCH_ERR or FETCH_TIMEOUT; STALL_CYCLES not counting a
    stalled abort or stop edge;
  - at N_TILES 4 and 16: WRSTN with a second SOFT_RESET inside another's
    WRSTN clocks;
  - the STALL figure after record 0, swept in Verilator over 15 values of
    N_TILES from 4 to 64, TAM_LATENCY 0 and 3 (all four at 4, 16 and 64),
    SHIFT_BEATS 1, 2, 3, 5 and 32, inward and outward, with each request's
    STALL clocks plus latency at or below the figure, and a subset again in
    Icarus.
- A SER_CMD write with `ctl_sel_i` 0 changes no field but starts the
  stored command, and a START is taken while WSC_SEL.EXTERNAL is 1 (the
  external source keeps the WSC through the run); the specification states
  both as the engine does them.
- A table line of `tests/mutants.tsv` is tied to its RTL line: any edit of a
  mutated line makes `make mutants` fail as stale until the table is redrawn.
- Four cover points are hit by one test each (`top_saturation` or
  `top_corner_n4`), so a change of those tests can fail `make coverage`.
- Coverage runs start from zero initial state (`+verilator+rand+reset+0`):
  from a random state one run executed an unreachable case default before
  the first reset edge and counted it. `make test` keeps random initial
  state.
- Verilator with random initial state can trip the bound check
  `a_wrstn_low_in_reset` when a bench's clock has a falling edge at time 0;
  the PRPG chip bench starts its clock and reset from declared values to
  avoid it, the other chip benches pass at their fixed seeds.
- Icarus 13 evaluates `$isunknown` on a memory word picked by a variable
  index wrongly at some widths; the MISR and netlist benches use
  `(^x) === 1'bx` instead.

herd_tam_tap:

- The pad boundary-scan register is the integrator's: the unit test uses a
  10-bit behavioural register and the chip-level test a one-flop stand-in.
- CTL_ACCESS shares the engine's control slave with no host in the tests;
  the arbitration with a host is the integrator's and is not tested.
- TCK beyond the limit is tested for legal states, one-clock enables, no
  hang and recovery only, as the chapter promises nothing else.
- The controller-state comparison of `tap_unit*` reads the TAP's internal
  state net, so those tests run on the RTL only; the routed netlist was run
  with `tap_alone` and `tap_chip` by hand, not by a make target.
- A CTL_ACCESS request whose Update-DR falling step is the end edge of the
  transfer in progress is refused. The suite checks this with an ACK at
  that edge (`tap_unit_bridge_edges`); with an ERR, with ACK and ERR
  together and at the timeout edge it was checked only by simulation runs
  outside the suite, in Icarus and Verilator at IR_W 3, 4 and 8.
- `make pnr` was run once, at IR_W = 4 (again after the short-scan check
  was added).
- The TCK limit of clk / 4 holds for a tester that reads TDO late in the
  high phase; a device that samples TDO at the rising edge (the next device
  of a board chain, a probe) needs four clocks of TCK low, as the chapter's
  Clocking section says (`tap_unit_rise_strobe` checks that figure).

herd_tam_prpg:

- The engine has no run-busy output, so at chip level the PRPG's
  `eng_busy_i` is tied low and the hand-over relies on software reading the
  engine's STATUS.RUN_BUSY first, as the chapter states; the PRPG still
  refuses a START with an engine strobe on its input in that clock and flags
  every engine strobe it drops during a run. An engine START while the PRPG
  runs is the integrator's rule and is not tested.
- One seed a run (no reseed within a run); inward patterns only (the PRPG
  forwards the engine's update strobe but never drives one).
- With `eng_busy_i` tied low, a PRPG START in a clock of an engine run that
  carries no strobe (prefill, an inactive slot, a stall, the drain) is
  accepted; the engine's later strobes are dropped with ERROR.COLLISION and
  that engine run's results are void with no error on the engine's side (the
  chapter states it).
- The edge at which a refused START or SEED write sets its error bit (the
  write's accept edge) was compared with the RTL only by simulation runs
  outside the suite, in Icarus and Verilator at (N_TILES, TAM_W,
  CHAIN_LEN, PRPG_W) (16, 8, 256, 32), (4, 1, 20, 16), (64, 3, 50, 24) and
  (5, 8, 64, 32); the committed tests read those bits a few clocks after
  the write, so a copy that sets them one edge late passes
  `tests/prpg.tests`. COLLISION's edge is checked in the suite, through
  `irq_o` (`prpg_edges*`).
- Not covered: RUN_CYCLES saturation (and the bound checker's saturated
  branch), a reset during a chip-level PRPG run; the period at PRPG_W = 24
  and 32 is proved by the model only (simulation checks a few hundred
  beats).

herd_tam_misr:

- The first pattern's unload of unknown chain contents is handled by a usage
  rule of the chapter (one pattern before ARM, or masked lanes); SHIFT_COUNT
  is 32 bits, so a longer run ends by STOP; no 64-bit signature width.
- The chapter now states the edges of a refused command's error bit,
  ERROR.STROBE and SLOT_COUNT, but the model still leaves those bits
  uncompared for a few clocks around them, so their race with a
  write-one-to-clear in the same clock is not checked. SLOT_COUNT
  saturation is not tested (no run reaches 2^32 - 1 slots).
