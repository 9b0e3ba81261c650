Top-level tests
===============

The top-level tests build the chip around the two tops and check it against
the reference model ``model/herd_tam_model.py``, written from the
specification alone. They are the lines of ``tests/top.tests``; each runs on
Verilator (with the bound checkers ``sva/engine_sva.f`` and
``sva/wrapper_sva.f``, random initial state) and on Icarus Verilog (from X).
``make test`` runs them with the unit tests.

Harness
-------

``tb/top/herd_tam_top_tb.sv`` (file list ``tb/top/top.f``) holds:

::

     wb_host ==ctl==> herd_tam_engine ==pat==> wb_pattern_mem
                        | wpi, wpc          ^ wpo          | wsc, wsi
                  [tam_pipe: fwd flops] [tam_pipe: return flops]
                        v                   |              v
     wrapper 0 .. N-1 (herd_tam_wrapper)  each around a tile_model
     serial chain: engine wsi -> wrapper 0 -> ... -> wrapper N-1 -> engine wso
     cascade_ring: tile k cascade outputs -> tile k+1 inputs (N-1 -> 0),
                   each wire injectable stuck-at-0/1 or swapped with its neighbour

- Top parameters (``param=``): ``N_TILES``, ``TAM_W``, ``CHAIN_LEN``,
  ``TAM_LATENCY``, the tile's widths ``IN_W``, ``OUT_W``, ``CASC_W``
  (defaults 16, 8, 256, 0, 8, 8, 4) and the pattern memory's size
  ``MEM_WORDS`` (default 8,192 words; the case's ``mem_words`` must match
  it, and the script's header checks that it does). Everything else comes from the case
  file in ``tests/cases/``: core chain lengths, the split of
  ``TAM_LATENCY`` between the forward (WPI, WPC) and return (WPO) flops,
  pattern counts, faults, slave latency and STALL.
- Functional bits of a tile: bits ``CASC_W-1..0`` are the cascade wires,
  the bits above them up to ``IN_W-2`` are primary inputs driven by the
  testbench, and the top bit (``IN_W-1`` in, ``OUT_W-1`` out) is the excluded
  pass-through port (``IN_EXCLUDE``/``OUT_EXCLUDE`` set on it only). Safe
  values: ``IN_SAFE`` = low ``IN_W`` bits of 0x5A5AA5A5, ``OUT_SAFE`` = low
  ``OUT_W`` bits of 0x3C3CC3C3.
- The reference model writes ``mem.hex`` (the pattern memory image) and
  ``script.hex`` into ``{rundir}``; the testbench finds them with
  ``$value$plusargs("rundir=%s")``. ``script.hex`` is a stream of commands,
  five words each (opcode and four arguments): register writes, reads with an
  expected value and mask, waits, slave configuration, fault injection, pin
  reset, port-level mode checks, run-time measurement, strobe counts,
  context checks, the WRSTN pulse against the run's end edge and the accept
  edge of the last write against the end edge and the WRSTN pulse, and the
  external WSC source: WSC actions held for a number of clocks, and scans
  (optional CaptureWR, up to 32 ShiftWR clocks, optional UpdateWR, one
  action a clock, back to back) that check the bits received on
  ``ext_wso_o`` against the model, and any sequence of external WSC actions
  driven back to back with WSO checked in chosen clocks; the mode watch's
  expected WIR updates, per tile, and the model's bypass register of every
  tile; the chain position of every cascade input cell in a
  serial EXTEST scan and SER_DOUT against the fault-free ring; per-tile
  strobe counts of a stopped run; DIAG_CTX2; the fail walk's count of
  recorded fails; STALL bursts of the pattern slave at edges counted from
  E0; a write accepted at an exact edge from E0 (the testbench checks the
  accept edge); STALL_CYCLES against an exact count; a record the pattern
  slave holds back in the next run and releases as ACK or ERR at an exact
  edge from E0 (the testbench checks that the request was accepted by
  then and the response sampled one edge later); a pin reset asserted in
  the clock ending at an exact edge from E0 (the run still busy then). The
  run-time check takes the exact run time with STALL_CYCLES checked on its
  own, for a stop whose lost slots after If do not add. The expected values
  and the fault list are in it;
  ``script.txt``, ``faults.txt`` and ``expected.txt`` are the readable
  copies.
- Continuous checks: the excluded port passes straight through every clock
  in every instruction; the START accept edge E0 and the rising edge of
  ``irq_o`` are taken from the buses at the falling edge; per-tile WPC
  strobes and pattern fetches are counted; where the script enables it,
  ``ext_wso_o`` must equal the chain's return ``wso_i`` every clock; a clock
  watchdog stops a hung test.
- Mode watch (where the script enables it): every clock, every tile's
  outputs, core inputs, core clock and scan enable, and WPO, against the
  tile's own instruction in force: core outputs and tile inputs in NORMAL
  and BYPASS; safe outputs and the input cells' values in INTEST; the update
  stages' values and safe inputs in EXTEST; safe both ways in ISOLATE; in
  the intermediate clock of a two-edge change safe both ways with clock and
  scan enable 0. WPO is 0 in NORMAL, ISOLATE and the intermediate clock, and
  in BYPASS the tile's parallel bypass register: the script gives the
  model's value of every tile's register, and from there the watch follows
  the specification (a WPC shift at the tile's pins in a BYPASS clock loads
  the WPI at the tile's pins; strobes in any other clock are ignored); after
  each run the script's value must equal the one the watch followed. The
  script gives the update stages' and input cells' values (the model's)
  and, before each WIR update, every tile's next instruction and whether its
  own select pairs need two edges; the testbench takes the clock with
  UpdateWR and SelectWIR at the wrappers' WSC as the end of the old
  instructions, and an UpdateWR the script did not announce fails.
- The external WSC source (``ext_wsc_i``, ``ext_wsi_i``) is driven like a
  chip-level 1149.1 TAP would: each action changes just after a rising edge
  and is taken by the next one; ``ext_wso_o`` is sampled at the falling edge
  before each ShiftWR edge. It is idle (no strobe, WRSTN high) otherwise.

The behavioural tile
--------------------

``tb/top/tile_model.sv`` has ``TAM_W`` core scan chains, chain s from the
case with length ``len_s`` >= 1. Cells are numbered g = offset(s) + q
(q = 0 at the head, offset(s) the sum of the lengths of chains below s),
M cells in all; u are the ``IN_W-1`` non-excluded core inputs and y the
``OUT_W-1`` non-excluded core outputs. With xs the flop outputs as seen by
the logic:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - wrapper enables
     - action at the rising edge
   * - clock enable 1, scan enable 1
     - every chain moves one cell towards its tail, head of chain s takes
       ``wrp_core_scan_o[s]``; ``core_wrp_scan_i[s]`` is the tail
   * - clock enable 1, scan enable 0
     - ``x[g] <= xs[(g-1) mod M] ^ (xs[g] & ~xs[(g+2) mod M]) ^ u[g mod (IN_W-1)]``
   * - clock enable 0
     - hold

Outputs: ``y[k] = xs[7k mod M] ^ (xs[(7k+3) mod M] & xs[(7k+4) mod M])``,
registered (a function of state only), so the cascade ring has no
combinational path through a tile; the excluded output equals the excluded
input. The next state mixes the state with every core input, cascade wires
included, and every cell is scanned out, so a stuck bit anywhere reaches a
scan cell within one capture. The core's reset loads an arbitrary known
state (pattern 0 is masked).

Faults, injected per tile by the testbench, any number at once:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - kind
     - effect
   * - scan cell g stuck at v
     - the flop output of cell g reads v in shift and capture alike
   * - logic g stuck at v
     - the functional D input of cell g is v (capture only)
   * - functional output k stuck at v
     - core output y[k] is v
   * - functional input i stuck at v
     - the core sees u[i] = v (after the wrapper)

The reference model
-------------------

``model/herd_tam_model.py`` (standard library only) holds the same tile
function and fault semantics, and from the specification:

- WBR placement: input cell j in segment ``j mod TAM_W``, output cell k in
  segment ``(n_in + k) mod TAM_W``; segment s is its input cells, core chain
  s, then its output cells. Core chains are balanced so that segment lengths
  differ by at most one and sum to the case's exposed cell count, which need
  not be a multiple of ``TAM_W`` (250 at ``TAM_W`` 8, 50 at ``TAM_W`` 3).
- Inward protocol per pattern: L shift beats, each sampling every segment's
  tail before shifting the beat's stimulus in, then one capture (core
  functional clock; output cells take y; input cells hold).
- Patterns from a seeded generator: random stimulus, or directed (all 0,
  all 1, 0x55/0xAA alternating by beat); the last pattern is the unload
  pattern. Masks: pattern 0 masked; lane s masked in beats ``b >= len_s``;
  optionally random mask bits dropped, or every lane that expects 0 masked
  (for the soft-reset runs: a WPO forced to 0 then fails). Lane bits at or above ``TAM_W`` and
  the reserved byte carry junk, which the engine must ignore.
- Expected context of every active tile: fail, first failing pattern, beat
  and mask, saturating fail count, failing-bit union; inactive tiles read
  zero. Run time ``N_TILES * PAT_COUNT * (L + 1) + N_TILES + TAM_LATENCY + 3``.
- Outward protocol (EXTEST, the wrappers' WBR segments without the core
  chains): per pattern L shift beats, one update beat (output update stages
  take their shift stages), one capture beat (input cells take the tile
  inputs, output cells hold), with L = ceil((n_in + n_out) / ``TAM_W``), the
  longest segment (2 at ``TAM_W`` 8, 5 at ``TAM_W`` 3). The whole ring is
  modelled: tile t's inputs at the capture are the cascade wires from tile
  t-1 (tile N-1 for tile 0), after every tile's update, through the injected
  wire faults, and the primary inputs the testbench holds; the excluded bit
  has no cell. Expected values from the fault-free ring, masks as inward
  (pattern 0, beats ``b >= len_s``). Run time ``N_TILES * PAT_COUNT * (L +
  2) + N_TILES + TAM_LATENCY + 3``.
- Outward runs with inactive tiles: a tile outside the mask gets no strobe,
  so it keeps driving its update stages, which the model tracks across the
  test (safe values after ``rst_n`` or WRSTN, the last pattern's load after
  an outward run in which the tile was active, the last load of a serial
  scan); the next tile captures them.
- Serial EXTEST: the data-register chain is every wrapper's WBR, segments
  0 to ``TAM_W - 1`` head to tail, wrapper 0 nearest WSI, ``N_TILES * (n_in
  + n_out)`` cells; a chain-long scan's shift j puts its bit at position
  T-1-j and receives the captured content of that position. CaptureWR loads
  the input cells from the tile inputs (cascade wires through the injected
  faults, primary inputs), UpdateWR the update stages from the output cells;
  shift-stage values not yet known (X out of reset) are not compared.
- Fail walk: the first-fail fields record the (FAIL_SKIP + 1)-th failing
  compare of a tile, ``first_valid`` (DIAG_CTX2) says whether there was one;
  fail, count and union do not depend on FAIL_SKIP.
- Stop on fail: the first failing compare of an active tile at slot index k
  (counted from the first slot, ``N_TILES * (Lp * p + b) + t``) stops the run
  when ``k + 2 + TAM_LATENCY`` is at most the number of slots minus one: then
  exactly the first ``k + 2 + TAM_LATENCY`` slots issue (their compares all
  count), the run time is ``N_TILES + k + 2 * TAM_LATENCY + 5``, STATUS reads
  STOPPED, STOP_MAP the active map, DONE_MAP and ABORT_MAP 0, and every
  tile's strobes are counted over the issued slots; otherwise the run is a
  normal one.
- Mode change: each instruction's pair of tile-output selects (safe,
  update) and core-input selects (safe, cell); at each edge a pair one
  select away from the target's takes it, a pair two away sets its safe
  select first, then takes the other. A change needs two edges when some
  pair is two away (INTEST, EXTEST and ISOLATE among themselves); the model
  checks that every mux is safe in the clock between.
- Parallel bypass register: an inward run over wrappers in BYPASS, NORMAL
  and ISOLATE. In BYPASS a tile's shift slot samples the register before
  the shift (the WPI of its previous shift slot) and loads the beat's
  stimulus; the capture beat moves nothing; in NORMAL and ISOLATE WPO is 0
  and the register holds. The register is 0 after ``rst_n``; after WRSTN
  the model claims no value, as the specification names none. The contexts
  follow from the records as for an inward run.
- ``model/herd_tam_gen.py --case <case> --out <rundir>`` writes the files of
  one test.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 16 22 62

   * - test
     - parameters
     - what it checks
   * - ``top_wir``
     - defaults
     - ID, CONFIG, SHIFT_BEATS reset value, ERR on unmapped offsets; every
       wrapper NORMAL out of reset (WIR readback) and transparent; WBY chain
       of N flops capturing 0; broadcast INTEST and readback; per-tile
       opcodes (all defined ones, and 0x4 to 0xE acting as BYPASS) by raw
       scans of up to 32 bits, UPDATE on the last, read back by a capture
       scan; port-level mode check of every tile after each load (outputs,
       core inputs, clock and scan enable, WPO 0); WIR shift without UPDATE
       leaves the modes; BYPASS and NORMAL broadcasts with transparency;
       wrapper reset command; reserved OP refused, ERROR write-one-to-clear;
       WSC_SEL.EXTERNAL: STATUS.WSC_EXT, serial commands refused with no
       serial control clock, a switch during a serial command refused
       (WSC_SEL_REFUSED)
   * - ``top_inward``
     - defaults (16 tiles, ``TAM_W`` 8, ``CHAIN_LEN`` 256)
     - three fault-free inward runs (two tiles inactive, one with a fault
       that must not show; directed patterns with dropped mask bits; all
       tiles): STATUS, ERROR, IRQ_STATUS, every map, strobe counts per tile,
       every tile's context through the diagnosis window, exact run time
   * - ``top_campaign``
     - defaults, 64 exposed cells (L = 8), 10 patterns
     - 200 seeded faults, 12 faulty and 4 fault-free tiles a run, 17 runs;
       FIGURE ``fault_campaign_located_pct``, target 95
   * - ``top_campaign_w3``
     - ``N_TILES`` 4, ``TAM_W`` 3, ``CHAIN_LEN`` 50, ``TAM_LATENCY`` 1
       (forward), 10 patterns
     - 200 seeded faults, 3 faulty and 1 fault-free tile a run, 67 runs
       sharing one pattern set; same figure and target
   * - ``top_runtime``
     - defaults, 64 exposed cells, 4 patterns
     - run time from E0 to the rising ``irq_o`` and RUN_CYCLES at slave
       latency 1, at ``N_TILES - 2`` and random 1..7 with 20 % STALL (stall
       counter 0), then latency ``N_TILES + 8``: STALL_CYCLES > 0 and run
       time = formula + STALL_CYCLES; two faulty tiles, no false fail
   * - ``top_corner_n4``
     - ``N_TILES`` 4, ``CHAIN_LEN`` 250, ``TAM_LATENCY`` 3 (2 forward,
       1 return), ``MEM_WORDS`` 73,728 (the build ``top_saturation`` needs)
     - slave at latency 2 exact; wait-stated slave with STALL; WIR write
       mid-run refused (SER_REFUSED, no serial control clock, the window
       reads 0 while busy, result and WIR intact); START while
       busy (START_BUSY, run unchanged, run time exact); ERR on a fetch and
       fetch timeout (abort cause, FAIL_ADDR, every active tile aborted,
       none passed); software abort; empty tile mask, PAT_COUNT 0,
       SHIFT_BEATS 0 (START_CONFIG, no fetch, no strobe, status and maps
       unchanged); pin reset in a parallel shift and in a serial shift, soft
       reset mid-run: every wrapper NORMAL (readback and port check), then a
       correct run; three more soft resets late in a fault-free run (pattern
       1 or 2, a shift beat, each time a different tile's slot last to
       issue) over patterns that compare only lanes expecting 1, so a slot
       sampled after its wrapper left INTEST would fail: STATUS right after
       the SOFT_RESET reads RUN_BUSY and SER_BUSY, a WIR broadcast (one run)
       or a START (another) accepted after the end edge but before the
       WRSTN pulse has ended is refused (SER_REFUSED, START_BUSY, checked
       that it fell in that window), WRSTN low in one pulse of 2 clocks
       starting no earlier than the clock after the end edge and at most 3
       clocks later, aborted with cause 3, FAIL_MAP 0, every tile in
       ABORT_MAP and none in DONE_MAP, every context 0, every wrapper
       NORMAL; then a correct run. Last, STALL bursts after record 0 at
       slave latency 2 (see Prefetch depth below): one run with four
       bursts of 8 clocks (2 x ``N_TILES``) in pattern 1, starting 0, 1, 2
       and 3 clocks after the clock in which a beat's record is popped: no
       stall, run time exact, every burst held a presented request; one run
       with a burst of 20 clocks (5 x ``N_TILES``): STALL_CYCLES > 0, run
       time = formula + STALL_CYCLES; two faulty tiles in each, contexts and
       maps exact
   * - ``top_corner_w3``
     - ``N_TILES`` 4, ``TAM_W`` 3, ``CHAIN_LEN`` 50, ``TAM_LATENCY`` 1
       (return)
     - the ``top_wir``, ``top_inward`` and ``top_runtime`` sequences at
       ``TAM_W`` 3 with a chain length that is not a multiple of it
   * - ``top_outward``
     - defaults (16 tiles, ``TAM_W`` 8), L = 2, 6 patterns
     - EXTEST broadcast over the serial chain, readback and port check; two
       fault-free outward runs (RUN_MODE.OUTWARD, SHIFT_BEATS = L): every
       tile passes, exact run time, STATUS, ERROR, maps, shift, update and
       capture strobes per tile, every tile's outputs equal to its update
       stages after the run, every context; then 18 runs with one cascade
       wire fault each (stuck-at-0, stuck-at-1, swapped in turn; pairs 0->1
       and 15->0 among them): the same checks against the model, and the
       reported failure mapped back to a tile pair and wires; then one run
       with RUN_MODE.STOP_ON_FAIL and a stuck wire: it stops at the
       receiving tile's first failing compare (slot k counted with
       Lp = L + 2), run time ``N_TILES + k + 2 * TAM_LATENCY + 5``
       (exact, and RUN_CYCLES), STATUS STOPPED, STOP_MAP = ACTIVE_MAP,
       DONE_MAP 0, shift, update and capture strobes per tile up to the
       stop, every tile's outputs equal to the update stages of the last
       update beat it got, every context and DIAG_CTX2, and the fault still
       located; FIGURE ``cascade_faults_located``, target all
   * - ``top_outward_w3``
     - ``N_TILES`` 4, ``TAM_W`` 3, ``CHAIN_LEN`` 50, ``TAM_LATENCY`` 1
       (forward), L = 5, 6 patterns
     - the ``top_outward`` sequence with 12 wire faults; the cascade inputs
       unload on two different shift beats, so a swap can first show on
       one of its two wires
   * - ``top_wsc_ext``
     - defaults, 64 exposed cells (L = 8), 3 patterns
     - the external WSC source. With WSC_SEL.EXTERNAL = 0 an external
       scan with CaptureWR and UpdateWR and an external WRSTN pulse reach
       no wrapper (no serial control clock, the engine's readback and the
       port check unchanged). With EXTERNAL = 1 (WSC_SEL reads 1,
       STATUS.WSC_EXT 1): per-tile opcodes (every defined one, 0x4 to 0xE)
       shifted in through ``ext_wsi_i`` (``N_TILES * 4`` ShiftWR clocks in
       parts of up to 32, then UpdateWR) and read back by CaptureWR and
       shift on ``ext_wso_o`` with the serial commands' chain mapping (tile
       N-1 first, least significant bit first), port-level mode check; a
       shift without UpdateWR leaves the modes; a WIR broadcast, a scan and
       a wrapper reset by SER_CMD each refused (SER_REFUSED, SER_BUSY 0, no
       serial control clock, modes kept); one external WRSTN clock: every
       wrapper NORMAL; INTEST loaded externally and an inward run with the
       external source selected (two faulty tiles, checked against the
       model, STATUS with WSC_EXT): WSC_SEL written with its own value
       mid-run sets no error, WSC_SEL = 0 mid-run is refused
       (WSC_SEL_REFUSED, value 1 kept), a SER_CMD mid-run refused; the
       engine's WRSTN (CTRL.SOFT_RESET) with the external source selected
       returns every wrapper to NORMAL (WRSTN is the AND of both), WSC_SEL
       kept. Back at EXTERNAL = 0 (STATUS.WSC_EXT 0): per-tile WIR scans
       and readback by the engine, external scans, UpdateWR and WRSTN with
       no effect, a correct inward run; WSC_SEL = 1 while a WIR broadcast
       is busy refused (value 0 kept, the broadcast completes); a pin
       reset returns WSC_SEL to 0. ``ext_wso_o`` equals ``wso_i`` every
       clock throughout
   * - ``top_outward_multi``
     - defaults, L = 2, 6 patterns
     - after a fault-free outward run, five runs with two cascade wire
       faults at once on different pairs (0->1 with 1->2, 15->0 with 8->9,
       then random; stuck-at-0, stuck-at-1 and swapped mixed): every map,
       strobe count, tile output and context against the model, and each
       failing tile's first failure mapped back to its pair and wires, one
       count per injected fault; then tiles 2, 3 and 15 inactive: no
       strobes, zero contexts, their outputs still the update stages of the
       previous run, the tiles after them failing exactly as the model
       predicts, the others passing; a run with two locatable faults between
       active tiles, one into an inactive tile (no effect anywhere) and one
       out of an inactive tile; a fault-free run with every tile active.
       FIGURE ``cascade_faults_located``, target all
   * - ``top_outward_multi_w3``
     - ``N_TILES`` 4, ``TAM_W`` 3, ``CHAIN_LEN`` 50, ``TAM_LATENCY`` 1
       (forward), L = 5
     - the ``top_outward_multi`` sequence with four two-fault runs and tile
       1 inactive
   * - ``top_extest_serial``
     - defaults (224 cells in the chain)
     - serial EXTEST through the engine: EXTEST broadcast, then chain-long
       data-register scans by SER_CMD (TARGET_DR, parts of 32 bits,
       CaptureWR before the first part, UpdateWR after the last), five
       scans a test: each unloads what every input cell captured and loads
       every output cell with the next values (the first two loads drive
       each tile's cascade wires 0101 and 1010, odd tiles inverted, so every
       wire takes both values and every neighbour pair differs), SER_DOUT
       checked against the model bit for bit (bits at or above LENGTH read
       0), every tile's outputs equal to its update stages afterwards; two
       fault-free tests, then four with one cascade wire fault (stuck-at-0
       on pair 0->1, stuck-at-1 on 15->0, a swap, another stuck-at-0): the
       testbench compares SER_DOUT with the fault-free ring's bits and maps
       every difference, through the model's map of chain positions, to a
       tile's cascade input cell; located when only one tile differs, only
       on cascade cells, and names the injected pair and wires. FIGURE
       ``serial_cascade_faults_located``, target all
   * - ``top_extest_serial_w3``
     - ``N_TILES`` 4, ``TAM_W`` 3, ``CHAIN_LEN`` 50, ``TAM_LATENCY`` 1
     - the ``top_extest_serial`` sequence (56 cells in the chain)
   * - ``top_n64``
     - ``N_TILES`` 64, other parameters at their defaults; 32 exposed cells
       (L = 4), 3 patterns
     - inward runs with three faulty tiles at slave latency 62
       (``N_TILES - 2``): no stall, run time exact; at latency 62 with
       STALL on 50 % of the clocks from record 0's acceptance on (record 0
       itself unstalled, so its wait is exactly the bound), 12 patterns:
       record 0's wait inside the bound, the slave held some request
       (FIGURE ``slave_stall_clocks_*`` > 0), no stall, run time exact; at
       random latency 1..31 with 20 % STALL: record 0's wait must be inside
       the bound, no stall, run time exact; at latency 72: STALL_CYCLES > 0,
       run time = formula + STALL_CYCLES, two faulty tiles, contexts and
       maps exact (no false fail); one fault campaign run of 6 patterns
       with 40 faulty and 24 fault-free tiles, every context and map
       against the model (FIGURE ``campaign_run_located``, no target: a
       fault the 6 patterns miss is not an error); last, a run of 4
       patterns at latency 62 with three STALL bursts of 160 clocks (2.5 x
       ``N_TILES``) after record 0, two starting in the clock after a
       beat's record is popped and one half a beat later: no stall, run
       time exact, every burst held a presented request (see Prefetch
       depth below)
   * - ``top_saturation``
     - ``N_TILES`` 4, ``CHAIN_LEN`` 250, ``TAM_LATENCY`` 3, ``MEM_WORDS``
       73,728; 2,100 patterns (67,200 records)
     - one inward run with FAIL_SKIP = 0xFFFF in which tile 1 (every core
       chain's tail and every core output stuck at 0, so every unloaded bit
       reads 0) fails 66,386 compares and reads fail_count 0xFFFF,
       first_valid 1 and the first-fail fields of its 65,536th failing
       compare (the first that sees the saturated count; the model checks
       that no later one replaces it), tile 2 (one fault) a count below it,
       first_valid 0 and zero first-fail fields with fail 1, tiles 0 and 3
       pass; contexts with DIAG_CTX2, maps, STATUS.STOPPED and STOP_MAP 0
       and run time against the model; FIGURE ``fail_count_tile1``,
       ``fail_count_tile2``, ``first_valid_tile*``,
       ``recorded_fail_pattern_tile*`` and ``recorded_fail_beat_tile*``
   * - ``top_fail_walk``
     - defaults, 64 exposed cells (L = 8), 6 patterns
     - three faulty tiles, one with 8 to 20 failing compares (16 with the
       case's seed), two with 2 to 5: the same pattern set rerun with
       FAIL_SKIP = 0, 1, ..., up to the largest count, every tile's
       DIAG_CTX0, DIAG_CTX1 and DIAG_CTX2 against the model's fail list
       entry for entry (the (FAIL_SKIP + 1)-th fail's pattern, beat and
       mask with first_valid 1, or zero fields with first_valid 0 once
       FAIL_SKIP reaches the tile's count, fail, count and union unchanged);
       FIGURE ``fail_walk_entries_listed``, every recorded fail of the walk
       read exactly, target the sum of the three counts; FAIL_SKIP 23 and
       0xFFFF, beyond every count; FAIL_SKIP 1 written during a run with
       FAIL_SKIP 0: that run records the first fails, the next START (not
       writing FAIL_SKIP) records the second; STATUS.STOPPED and STOP_MAP 0
       in every run
   * - ``top_stop``
     - defaults, 64 exposed cells (L = 8), 4 patterns
     - RUN_MODE.STOP_ON_FAIL: fault-free, the normal run time and a normal
       end; patterns compared only from pattern 1, beat 4 on, with a tile
       failing there, the next tile failing in the same beat (a drained
       slot: both in FAIL_MAP), a tile failing only later (not in FAIL_MAP)
       and an inactive tile failing there too (no stop from it): the run
       ends at ``N_TILES + k + 2 * TAM_LATENCY + 5`` from START (exact, and
       RUN_CYCLES), STATUS RUN_END, STOPPED, ANY_FAIL, STOP_MAP = ACTIVE_MAP,
       DONE_MAP and ABORT_MAP 0, per-tile strobes up to the stop, every
       context; the same with FAIL_SKIP 1; a first fail only in the last
       shift beat at tile 15, the last that still stops (the capture beat
       issues one slot); random faults on four tiles with and without stop
       on fail; the mid-run stop again at slave latency 18 (``N_TILES`` +
       2, beyond the bound): record 0 comes 4 clocks after the first slot
       is due (the model's figure from Timing), STALL_CYCLES = 4 exactly,
       run time and RUN_CYCLES = ``N_TILES + k + 2 * TAM_LATENCY + 5`` + 4,
       strobes, maps and contexts as without the stall; the mid-run stop
       with a CTRL.ABORT write accepted at an exact edge (checked by the
       testbench) so that the abort is taken one edge before the stop edge
       S (aborted: no slot drains after the failing one, so the tile
       failing in the next slot is not in FAIL_MAP, run time one clock
       shorter), at S (abort wins: STATUS ABORTED with cause 3, STOPPED 0,
       ABORT_MAP = ACTIVE_MAP, STOP_MAP and DONE_MAP 0, the stop's end
       clock, strobes and contexts) and one edge after S (ignored: the run
       ends stopped, as without it)
   * - ``top_stop_n4``
     - ``N_TILES`` 4, ``CHAIN_LEN`` 250, ``TAM_LATENCY`` 3, L = 32, 4
       patterns
     - the ``top_stop`` sequence where four slots issue after the failing
       one (the failing tile's next visit among them); in the last shift
       beat tile 2 is the last slot that stops the run (the run's very last
       slot is not issued) and tile 3's first fail comes too late: the run
       completes normally with tile 3 failed; the stalled stop at latency 6
       (4 stall clocks); with the abort one edge before S three slots drain
       instead of four
   * - ``top_stop_drain``
     - defaults, 64 exposed cells (L = 8), 4 patterns
     - stop on fail around a stall of the issue stage, resets in the drain
       and fetch ERRs at the stop edge. Each run's patterns compare only in
       the beats of its chosen slots, and each chosen slot's tile gets a
       single fault whose first failing compare is there: the first
       failing slot k and, where the tiles differ, the next slot, the last
       drained one, the first one not issued or the held one. The stall: the
       pattern slave holds back record L + 2 (pattern 1, shift beat 2) and
       releases it at an exact edge from E0, so that its beat's first slot,
       due at edge T, issues a chosen number of clocks late (the testbench
       fails the run as bench timing unless the record was requested by the
       release and its ACK sampled at the release edge + 1); the model
       gives every slot's issue edge from the specification's Stall rule, S
       = If + 2 + ``TAM_LATENCY``, the slots issued before S, the lost slots
       at issue edges before S (the clock ending at S is not one) and the
       end edge S + ``TAM_LATENCY`` + 2: S = T (the stall's first clock),
       the record held for good and for that clock only; a stall from If +
       1 through S, held for good and ending at S; one lost slot at each
       edge If + 1 to If + 1 + ``TAM_LATENCY`` (STALL_CYCLES 1, S
       unchanged); three lost slots before If (run time and STALL_CYCLES +
       3). Each run: run time from START to ``irq_o`` and RUN_CYCLES exact,
       STALL_CYCLES exact, STATUS, ERROR, FAIL_ADDR, IRQ_STATUS, the fail,
       abort, done, active and stop maps, per-tile strobes up to the stop
       and every context (DIAG_CTX0/1/2). Then, with the first fail at
       pattern 1, beat L / 2, tile 1: a SOFT_RESET written at an exact edge
       so that its abort is taken at S (aborted, cause 3) and at each edge
       S + 1 to S + ``TAM_LATENCY`` + 2 (ignored: stopped), WRSTN low for 2
       clocks after the end edge, every wrapper NORMAL (WIR readback, port
       check), STATUS and registers kept; a pin reset asserted in each
       clock of the drain (ending at S + 1 to S + ``TAM_LATENCY`` + 2),
       checked not to come after the end: strobes of the slots issued
       before S only, every register at its reset value, every wrapper
       NORMAL, then the same stopped run checked in full; a fetch ERR on
       the first record needed after S + 1, released as ERR so that the
       engine samples it at S - 1 (the abort at S wins: cause 1,
       FETCH_ERR, FAIL_ADDR the record's address, ABORT_MAP), at S
       (stopped, FETCH_ERR, FAIL_ADDR, IRQ_STATUS.ERROR) and at S + 1
       (stopped, no error bit, FAIL_ADDR 0; where CYC were already low in
       that clock the ERR could not be sampled and the testbench notes it)
   * - ``top_stop_drain_n4``
     - ``N_TILES`` 4, ``CHAIN_LEN`` 250, ``TAM_LATENCY`` 3 (two forward,
       one return), L = 32, 4 patterns
     - the ``top_stop_drain`` sequence with four slots in flight after the
       failing one: four lost slots when the stall runs from If + 1
       through S, one lost slot at each of the four edges If + 1 to
       If + 4 (at the last the held slot would issue at S), SOFT_RESET at
       S to S + 5 and pin resets in the five drain clocks
   * - ``top_modes``
     - defaults
     - glitch-free mode change: the WBR loaded by one serial EXTEST scan
       with values away from the safe ones (update stages and input cells),
       then 36 WIR broadcasts that walk through every ordered pair of
       NORMAL, INTEST, EXTEST, ISOLATE, BYPASS and the undefined opcode 0x9
       (self-changes included): one-edge changes switch at the UpdateWR
       edge, the six two-edge ones (INTEST, EXTEST, ISOLATE among
       themselves) show one intermediate clock with every tile's outputs
       and core inputs safe, clock and scan enable 0 and WPO 0, then the new
       instruction. Then different instructions on different tiles at once:
       37 chain-long raw WIR scans through the serial controller (two
       commands of 32 bits, UpdateWR after the last only), tile t following
       the same closed walk from offset 5t, so that every tile takes every
       ordered pair once and each update mixes one-edge and two-edge
       changes; each tile is checked against its own instruction, with the
       intermediate clock only where its own pairs need one; the CaptureWR
       of each scan reads every tile's instruction back. Then WPO in
       BYPASS: three raw scans give the tiles BYPASS, 0x9, NORMAL and
       ISOLATE in turn (t mod 4, then moved by two, then back), each
       followed by an inward run (L = 4, 3 patterns, tiles 5 and 10
       inactive) whose records expect the previous beat's stimulus on every
       lane: every tile's context, the maps, exact run time and strobes
       against the model, which follows each tile's bypass register (BYPASS
       tiles pass, a BYPASS tile whose register was loaded two runs before
       and held through a run in NORMAL or ISOLATE passes, NORMAL and
       ISOLATE tiles fail with WPO 0 on every lane), and every clock the
       watch's WPO check. The mode watch is on every clock from the first
       broadcast to the last run; WIR readback and port check at the end.
       FIGURE ``mode_changes_watched`` (target 77), ``intermediate_clocks``
       (clocks with a tile intermediate, target 43),
       ``tile_intermediate_clocks`` (summed over the tiles, target 198),
       ``mode_watch_clocks``
   * - ``top_modes_ext``
     - defaults
     - the intermediate clock with WSC actions in it, through the external
       WSC source (one action a clock, back to back) under the mode watch:
       EXTEST to INTEST with CaptureWR in the intermediate clock, after
       which the WIR shift reads INTEST out of every tile; INTEST to EXTEST
       with WRSTN low in the intermediate clock: two intermediate clocks,
       then NORMAL, update stages safe; ISOLATE to EXTEST with ShiftWR
       (data register) from the intermediate clock on: the first shift
       moves nothing, the next 31 bits on WSO are the boundary registers'
       tail as the model has them. FIGUREs as ``top_modes`` (targets 6,
       4 and 64)

Random STALL and the latency bound. The specification's bound counts the
read latency plus the STALL clocks before record 0 is accepted. The
testbench measures record 0's wait (its ACK edge minus E0 + 2) and prints it
as a FIGURE; inside the bound the run must be exact with no stall, beyond it
the run time must be the formula plus STALL_CYCLES. At latency
``N_TILES - 2`` a STALL clock before record 0 already breaks the bound, so
the slave's STALL can be held off until record 0 is accepted (the script's
slave configuration says so): the testbench sets the slave's STALL share to
0 before each START and to the configured share at the clock record 0 is
accepted, counts the clocks in which the slave stalls a presented request,
and fails the run if there are none.

Prefetch depth. The latency bound alone needs little prefetch: with the
slave at ``N_TILES - 2`` and no STALL, a record requested in the clock
after a pop makes room still arrives before its beat. The runs without
bursts (``top_runtime``, ``top_corner_n4``, ``top_n64``, random STALL
after record 0 included) pass with a prefetch depth of 2; with a depth of
1 only ``top_n64``'s run with STALL after record 0 stalls. Four records
matter for STALL after record 0, which the bound does not limit. A record is needed every ``N_TILES`` clocks,
so D records hold about D x ``N_TILES`` clocks of beats, and at the latency
bound a STALL burst of B clocks is covered when B + ``N_TILES`` <= D x
``N_TILES``. The script names each burst by the edges, counted from E0, of
its first and last STALL clock; the model places them from the slot timing
of the specification's Timing section (the record of shift beat b of
pattern p is popped at the issue edge of that beat's first slot). The
testbench raises the slave's STALL over exactly those clocks, fails the
run if STALL is low in one of them or if a burst held no presented
request, and prints the held clocks as a FIGURE. ``top_corner_n4``'s bursts
of 2 x ``N_TILES`` need three records (a depth of 2 stalls), ``top_n64``'s
of 2.5 x ``N_TILES`` need four (a depth of 3 stalls).

The outward test
----------------

Every tile takes the same stimulus, so the expected record of a beat is
the same for every tile, and the testbench holds the primary inputs of
every tile at the script's value for the run (``pi_fixed``); the excluded
bits keep toggling. The pattern set is redrawn until every cascade wire
drives both values and every neighbour pair differs in some tested capture
(patterns 0 to P-2), so every single stuck or swapped wire is detected.

A wire fault on pair k (tile k -> k+1) can only change what tile k+1's
input cells capture. The testbench maps a report back to a wire from the
engine's registers alone: exactly one tile t in FAIL_MAP names pair
(t - 1) mod N -> t; its DIAG_CTX0 first failing beat b and DIAG_CTX1 first
failing mask name, lane by lane, the cell at position ``len_s - 1 - b`` of
segment s, which the model gives it as a wire map (beat, lane -> cascade
input bit). The fault is located when the pair is the injected one, every
failing lane of the first failing record is a cascade input cell and those
wires are among the injected ones (one wire for a stuck fault, one or both
for a swap). Independently every map and every context must equal the
model's. FIGURE ``cascade_faults_located = <n> of <m> (target all)``.

Negative controls (generated scripts altered by hand, not in the suite):
the fault injected on the next pair, not injected, on another wire, the
model's pair for the locate step moved by one, RUN_MODE left at 0, the
primary inputs driven to another value than the model's, an expected tile
output altered: each makes the test fail.

The fault campaign
------------------

Faults are drawn from the case's seed: 40 % scan cell, 30 % logic, 15 %
functional output, 15 % functional input, index uniform, stuck-at value
uniform; one fault a faulty tile, faulty tiles chosen at random each run.
A fault counts as located when all of these hold:

- the model predicts a detection (a fault the patterns cannot see counts as
  missed, not removed);
- the tile's bit is set in FAIL_MAP;
- DIAG_CTX0 (fail, first failing pattern and beat) equals the model's;
- the first failing bit mask in DIAG_CTX1 equals the model's;
- no fault-free tile of that run is in FAIL_MAP.

The figure is located / 200 in percent. Independently, every context
(count and union included) and every map must equal the model's or the test
fails.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - target
     - measured by
     - FIGURE
   * - no lost slot while latency <= ``N_TILES - 2``
     - ``top_runtime``, ``top_corner_n4``, ``top_n64`` (STALL bursts
       after record 0 in both of the latter)
     - ``stall_cycles_*``, ``record0_wait_*``, ``slave_stall_clocks_*``,
       ``burst_held_request_clocks_*``
   * - run time ``N_TILES * PAT_COUNT * (L + 1) + C``, C = ``N_TILES +
       TAM_LATENCY + 3``
     - ``top_runtime``, ``top_inward``, ``top_corner_*``, ``top_n64``,
       ``top_saturation``, ``top_stop*`` (stop on fail, fault-free)
     - ``run_time_*``
   * - 95 % of 200 seeded faults on the right tile, pattern, beat and mask
     - ``top_campaign``
     - ``fault_campaign_located_pct``
   * - outward run time ``N_TILES * PAT_COUNT * (L + 2) + C``
     - ``top_outward``, ``top_outward_w3``
     - ``run_time_*``
   * - a stuck or swapped cascade wire located to the right tile pair
     - ``top_outward``, ``top_outward_w3``, ``top_outward_multi*`` (two at
       once); serially ``top_extest_serial*``
     - ``cascade_faults_located``, ``serial_cascade_faults_located``

All are measured by ``make test``.

Not covered here: faults on the non-cascade outputs, a serial scan of the
WBR through the external port, a WSC_SEL change in the SER_BUSY window of a
soft reset, isolation under EXTEST capture; a second
UpdateWR in the intermediate clock of a two-edge mode change, WPC strobes
there (the engine cannot place one there), a data-register CaptureWR or
UpdateWR there; WPO in BYPASS at ``TAM_W`` below 8 or with
``TAM_LATENCY`` above 0 (``top_modes`` runs at the defaults); a fetch
timeout at or after the stop edge (the engine unit test has it: its count
depends on the pattern bus's timing, which the model does not follow); a
saturated tile's first-fail fields with FAIL_SKIP 0 (the saturation run
uses 0xFFFF).

What was run
------------

``python3 tests/run.py -k top -j 3``: all 21 tests pass on Verilator
5.052 (with the bound checkers) and Icarus Verilog 13, 42 runs in under
five minutes including four Verilator builds (the ``N_TILES`` 64 build
takes about two minutes). The longest runs: ``top_saturation`` about 18 s
on Verilator and 76 s on Icarus, ``top_n64`` 16 s and 37 s, ``top_modes``
3 s and 25 s; every other run is under 20 s; the runs of all 21 tests sum
to about 70 s on Verilator and 240 s on Icarus. Figures:
``cascade_faults_located`` = 19 of 19 (``top_outward``), 13 of 13
(``top_outward_w3``), 12 of 12 (``top_outward_multi``), 10 of 10
(``top_outward_multi_w3``); ``serial_cascade_faults_located`` = 4 of 4
(both ``top_extest_serial*``); outward ``run_time_*`` = 403 and 176, equal
to the formula; ``fault_campaign_located_pct`` = 100.0 in both campaigns
(200 of 200 each); every ``run_time_*`` equal to its formula with
``stall_cycles_*`` = 0 inside the bound; beyond the bound 10 stall cycles
and run time = formula + 10. ``top_n64``: 1,027 clocks at latency 62, 3,907
(12 patterns) at latency 62 with STALL after record 0 (record 0 wait 62,
44 stalled request clocks on Verilator, 38 on Icarus, 0 stall cycles),
``campaign_run_located`` = 40 of 40, 1,347 clocks (4 patterns) with the
three STALL bursts, 0 stall cycles, 448 held request clocks.
``top_corner_n4``: 538 clocks with the four bursts, 0 stall cycles, 26 held
request clocks; 546 with the 20-clock burst, 8 stall cycles.
``top_fail_walk``: 21 of 21 recorded fails listed (16, 3 and 2 on the three
tiles). ``top_saturation``: ``fail_count_tile1`` = 65,535 (66,386 failing
compares), ``first_valid_tile1`` = 1, ``recorded_fail_pattern_tile1`` =
2,073 and ``recorded_fail_beat_tile1`` = 2 (the 65,536th fail),
``fail_count_tile2`` = 33,142 with ``first_valid_tile2`` = 0. The FIGURE
names of a stop-on-fail run end in ``_first_fail_slot<k>``, so every name
is printed once per test. ``top_stop``: 595 clocks fault-free with stop on
fail (the normal run time), stops at 234 (k = 213) and 580 (k = 559); at
latency 18, 238 with 4 stall cycles; with the abort one edge before, at
and after S: 233 (aborted), 234 (aborted), 234 (stopped). ``top_stop_n4``:
538, 212 (k = 197), 537 (k = 522), 538 (k = 523, too late to stop); at
latency 6, 216 with 4 stall cycles; with the abort: 211, 212, 212.
Outward stops: 105 clocks (k = 84, ``top_outward``) and 53 (k = 42,
``top_outward_w3``). ``top_modes``: 77 WIR updates (36 broadcasts, 37
per-tile loads, one broadcast and three per-tile loads for the bypass
runs), 43 clocks with a tile intermediate and 198 tile intermediate clocks
over 7,788 watched clocks, 252 BYPASS shifts followed; each bypass run
259 clocks, as the formula; ``top_modes_ext``: 6 updates, 4 and 64
intermediate clocks over 428.

``top_stop_drain`` and ``top_stop_drain_n4`` were added later and run with
the whole manifest (``python3 tests/run.py -k top_ -j 2``, which also runs
``cov_top_w1`` of the coverage manifest on the same testbench): all 23
tests and ``cov_top_w1`` pass on both simulators, 48 runs; the two new ones
take 4 and 2 s on Verilator, 18 and 6 s on Icarus. Their stops: at the
defaults k = 174 (S at the stall's first clock, run time 195, 0 lost
slots), k = 175 (stall from If + 1, 196, 1 lost), k = 176 (three lost
slots before If, 200), k = 209 for the resets and the ERRs (230); at
``N_TILES`` 4, k = 135 (150, 0 lost), k = 139 (154, 4 lost, or 1 lost
with the one-clock stall), k = 138, 137, 136 (153, 152, 151, 1 lost each),
k = 140 (158, 3 lost), k = 197 for the resets and the ERRs (212). No run
printed the note for an ERR at S + 1 that CYC could not carry.

Negative controls for the drain tests (RTL copies in a build folder, one
line changed, run on Icarus; ``top_stop`` and ``top_stop_n4`` pass against
each): the clock ending at a stop counted as a lost slot when the issue
stage is stalled there: both ``top_stop_drain*`` fail on STALL_CYCLES; no
stop taken at a stalled issue edge: both fail on the run time and STOPPED;
an ERR sampled in the clock of the fetch stop pulse (S + 1) not ignored:
both fail on ERROR and FAIL_ADDR (``top_corner_n4`` passes against it).

Negative controls for the per-tile loads and WPO in BYPASS (RTL copies in
a build folder, one line changed, run on Verilator): each makes
``top_modes`` fail, and each passes ``top_modes`` and ``top_modes_ext`` as
they were before those checks:

- a raw WIR scan updating after every part, not the last only (serial
  controller): at the first per-tile load, the tiles take the half-shifted
  chain's opcodes (an UpdateWR the script did not announce);
- WPO showing the bypass register in every instruction (wrapper): WPO not 0
  in NORMAL once the register holds a value; also the bound checker's
  idle-WPO assertion, and on Icarus with the watch's WPO checks removed the
  contexts differ from the model's;
- the bypass register's lanes rotated by one (TAM wiring): WPO in BYPASS
  differs from the register the watch follows; with the watch's WPO checks
  removed, FAIL_MAP and every BYPASS tile's context differ from the
  model's;
- the bypass register shifting on WPC shift in every instruction: a tile
  loaded in NORMAL shows it in the next BYPASS run; with the watch's WPO
  checks removed, FAIL_MAP differs from the model's.

Negative controls (RTL copies in a build folder, not in the suite), each
making the named test fail: both selects of a mux flipped in one edge (no
break-before-make): ``top_modes`` and ``top_modes_ext``, core inputs not
safe in the intermediate clock; the first-fail record on fail FAIL_SKIP
rather than FAIL_SKIP + 1 for a nonzero FAIL_SKIP: ``top_fail_walk``; the
stop taken one clock late: ``top_stop`` and ``top_stop_n4``, run time one
clock long; the fail count wrapping instead of saturating:
``top_saturation``; a prefetch depth of 1: ``top_n64`` fails in the run
with STALL after record 0 (41 stall cycles), the run at latency 62 without
STALL passes. Run on Icarus with the tests as they now stand, and with the
tests before the STALL bursts, the stalled and aborted stops, the outward
stop and FAIL_SKIP 0xFFFF were added (those pass against every copy below):

- prefetch depth 2: ``top_corner_n4`` (7 stall cycles in the burst run)
  and ``top_n64`` (160) fail; ``top_runtime`` and ``top_stop*`` pass;
- prefetch depth 3: ``top_n64`` fails (64 stall cycles);
  ``top_corner_n4`` passes, as its bursts need only three records;
- a stop that wins over an abort in its clock: ``top_stop`` and
  ``top_stop_n4`` read STOPPED where ABORTED is expected;
- an abort also taken after the stop edge: ``top_stop`` and
  ``top_stop_n4``, run time one clock long (also passes the earlier
  ``top_corner_n4``);
- stall clocks not counted while STOP_ON_FAIL is latched: ``top_stop`` and
  ``top_stop_n4``, no stall counted (also passes the earlier
  ``top_runtime`` and ``top_corner_n4``);
- no stop on fail in outward runs: ``top_outward`` and ``top_outward_w3``,
  the full run time (403 and 176 clocks for 105 and 53); ``top_stop*``
  pass;
- first_valid left out of the record condition: ``top_saturation`` on
  Icarus (tile 1 records its last fail, pattern 2,099 beat 31, for the
  model's 65,536th) and on Verilator (the bound checker's "first-fail
  fields changed without a record"); the earlier ``top_saturation`` and
  ``top_fail_walk`` pass.

Earlier negative controls (run when those tests were written, not rerun
since): a first failing beat or a run time altered by one in a
generated script, and RTL copies with the first failing beat off by one or
the WPO mux selected one slot early, each make a test fail. The soft-reset
runs of ``top_corner_n4`` fail on both simulators against an engine that
drives WRSTN at the SOFT_RESET accept and has no SER_BUSY window: WRSTN five
clocks before the end edge, a false fail on the tile whose slot issued last,
SER_BUSY read 0, the WIR broadcast and the START after the end edge
accepted. ``top_wsc_ext`` fails on Icarus against each of these RTL copies:
the engine's WRSTN not ANDed in while the external source is selected, the
external WRSTN ignored, SER_CMD not refused while EXTERNAL is 1, a WSC_SEL
change accepted while a run is busy, a write of the current WSC_SEL value
refused, ``ext_wso_o`` tied to 0, ``ext_wsi_i`` ignored, the select stuck
at the engine, the select stuck at the external source, and the external
WRSTN reaching the wrappers while the engine is selected.
