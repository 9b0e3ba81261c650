# herd-tam

herd-tam is an IEEE P1500 core test wrapper and a time-shared test engine for
an ASIC built from many identical tiles, in synthesizable SystemVerilog. It
ships two tops, each usable alone: `herd_tam_wrapper`, one per tile (WIR, WBY,
a boundary register of input and output cells with per-port exclusion and safe
values, the serial port WSI/WSO with its WSC and the parallel port WPI/WPO),
and `herd_tam_engine`, one per chip (a Wishbone B4 pipelined control slave, a
Wishbone B4 pipelined pattern-fetch master, a round-robin slot sequencer that
serves one tile a clock, a shared checker with a diagnosis context per tile,
and the serial controller). Identical tiles share one pattern fetch and one
checker. The specification is `doc/spec.rst`.

## Layout

| folder | contents |
|---|---|
| `rtl/` | the RTL, one module per file; `rtl/engine.f` and `rtl/wrapper.f` list each top's files |
| `sva/` | bound assertion checkers (Verilator runs only) and their file lists |
| `tb/` | testbenches and testbench parts (tile model, Wishbone memory and host) |
| `model/` | the reference model, Python 3 standard library, written from the specification |
| `tests/` | the runner `run.py` and the test manifests `*.tests` |
| `tests/cases/` | test inputs the project writes itself |
| `tests/fixtures/` | test inputs taken from elsewhere (none so far, so the folder is absent) |
| `doc/` | the specification and the test plan (reStructuredText) |
| `lint/` | Verilator and slang waivers, each with its reason |
| `elab/` | the Yosys elaboration check |
| `flow/` | OpenROAD flow settings and timing constraints of each top (`make pnr`) |
| `.ci/` | the continuous-integration entry point |

Everything a target produces goes to `build/`, which git ignores.

## Requirements

- Verilator 5.052
- Icarus Verilog 13 (`iverilog -g2012`, `vvp`)
- slang 11
- Verible (`verible-verilog-format`)
- Yosys 0.69 with the built-in `read_slang` front end
- Python 3.11 or newer (standard library; docutils for the document check)
- GNU Make 4

## Test command

```
make ci
```

runs lint, elab and every test, and closes with one line
`N passed, N failed` (lint and elab count as one check each). Continuous
integration runs `bash .ci/run`, which installs docutils if it is missing,
checks that every tool above is on PATH and then runs `make ci`.

## Make targets

| target | what it does |
|---|---|
| `make help` | lists the targets |
| `make lint` | `verilator --lint-only -Wall` (waivers in `lint/verilator.vlt`) and slang (`lint/slang.flags`) on both tops at the default parameters and at other sets (engine: N_TILES = 4 with TAM_LATENCY = 3, N_TILES = 64, N_TILES = 5 with TAM_W = 3; wrapper: TAM_W = 3 with odd widths and excluded bits, TAM_W = 1); `verible-verilog-format --verify` on every file of `rtl/`, `sva/`, `tb/`; docutils on `doc/*.rst` with warnings as errors |
| `make elab` | Yosys `read_slang` of each top (engine at N_TILES = 16, 4 and 64; wrapper at the lint sets), then `check -assert` and explicit checks: it fails on any latch, combinational loop, undriven bit or multiply driven net |
| `make test` | `python3 tests/run.py`: every test of `tests/*.tests` on both simulators; `TEST_ARGS` passes options (`-k NAME`, `--sim verilator`, `-j N`, `--list`) |
| `make ci` | lint, elab and test in one run |
| `make clean` | removes the outputs of the targets above |
| `make pnr` | OpenROAD flow of the wrapper, then the engine, at their default parameters, sky130hd, 50 MHz, slow and fast corners, in `build/pnr/<top>/`; needs `FLOW_HOME` and `PDK_ROOT`; fails on negative setup or hold slack or a router DRC violation; not part of `make ci` (about 2 minutes for the wrapper, 8 to 11 for the engine on 8 cores) |
| `make coverage`, `make formal`, `make mutants` | not yet available: each fails |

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
parameters (Verilator with `--binary --timing --assert`, implicit nets and elaboration `$fatal` as errors, random initial state
`--x-initial unique --x-assign unique`; Icarus with `-g2012`; `-DSIM`, include
folders `rtl` and `tb`), runs the `pre` command, then the simulation from the
repository root with `+rundir=<run folder>` and `+seed=<n>` (Verilator adds
`+verilator+rand+reset+2 +verilator+seed+<n>`). A run passes when it exits 0,
prints a line starting `TEST PASSED` and prints no line containing
`TEST FAILED`, `%Error`, `%Fatal`, `Assertion failed`, `ERROR:` or `FATAL:`.
Logs are in `build/run/<simulator>/<test>/log.txt`. The runner prints every
`FIGURE:` line of the logs. A known failing test that fails is reported but
not counted; one that passes counts as a failure until it leaves the known
issues.

## Targets

The requirements' targets and what `make test` measured on the latest run
(both simulators agree; each test prints its `FIGURE:` lines):

| target | requirement | measured by `make test` |
|---|---|---|
| no lost slot while read latency <= N_TILES - 2 | 0 stall cycles | 0 at latency 1, 14 and with random STALL inside the bound, N_TILES = 16 (`top_runtime`); 0 at latency 2, N_TILES = 4 (`top_corner_n4`); beyond the bound (latency 24 at 16 tiles, 12 at 4 tiles) the stalls are counted and the run time grows by exactly that count |
| inward run time | N_TILES x PAT_COUNT x (L + 1) + C, C = N_TILES + TAM_LATENCY + 3 (specification, Timing) | equal to the clock at every latency within the bound, START accept to end, and RUN_CYCLES equal (`top_runtime`, `top_corner_n4`, `top_corner_w3`, `engine_seq`) |
| seeded tile faults reported on the right tile, pattern, beat and mask | >= 95 % of 200 | 100.0 % (200 of 200) at N_TILES = 16, TAM_W = 8 (`top_campaign`) and at N_TILES = 4, TAM_W = 3 (`top_campaign_w3`) |
| 50 MHz on sky130hd, slow and fast corners | no negative setup or hold slack, every net routed, no router DRC violation | `make pnr`: wrapper setup +9.80 ns (slow) / +11.27 ns (fast), hold +0.24 / +0.11 ns; engine setup +9.16 / +11.42 ns, hold +0.51 / +0.14 ns; both routed, 0 DRC |
| stuck or swapped cascade wire located to the right tile pair | every one | 18 of 18 at N_TILES = 16, TAM_W = 8 (`top_outward`); 12 of 12 at N_TILES = 4, TAM_W = 3 (`top_outward_w3`) |

## Known issues

Every test registered in `tests/*.tests` passes on both simulators; none is
marked `xfail`. What is not built, not run or not covered:

- The outward test (`top_outward`, `top_outward_w3`) injects one cascade
  wire fault at a time, on cascade wires only, with every tile active; more
  than one wire fault at a time, inactive tiles in an outward run and faults
  on the other tile outputs are not tested.
- A serial scan of the WBR in EXTEST is checked in the wrapper's unit test,
  not through the engine's serial controller.
- A boundary cell's output mux has two select flops (safe value, then cell
  or update stage). An instruction change that flips both at one edge
  (EXTEST to INTEST or ISOLATE and back) can pass the third input for the
  skew between the two flops; found by design review, not changed.
- The wrapper gives simultaneous WPC strobes, and WPC with WSC strobes on the
  WBR in EXTEST, a fixed priority (capture, shift, update; a serial shift
  takes the serial path) that the specification does not state; the engine
  never drives them and no test checks them.
- Fail-count saturation is checked in the checker's unit test only
  (`engine_checker_n4_sat`); the top-level tests never reach it.
- `make coverage`, `make formal` and `make mutants` are not built yet and
  fail when called.
- `make pnr` has been run at the default parameters only (engine at
  N_TILES = 16, not 64). The synthesized netlists have not been simulated
  (one top-level test, and leaving reset from X in Icarus), and no DRC or LVS
  beyond the router's own check has been run.
- A one-off probe applied 24 one-line faults to copies of the RTL and ran
  the Verilator suite: 18 were caught; 3 survivors were argued equivalent (an
  unread reset value, a redundant fetch flag, a compare gated again
  downstream). The other 3 (ERR in the clock the fetch timeout expires,
  FAIL_ADDR's reset value, an over-tight parameter check that Verilator
  builds reported only as a warning) led to new checks; see the test plan.

