TAP tests
=========

The tests of ``herd_tam_tap`` are the lines of ``tests/tap.tests``. They are
written from the TAP chapter of the specification and, at chip level, the
engine and wrapper chapters; none reads the TAP's RTL. Every test runs on
Verilator (with the bound checker ``sva/tap_sva.f``, and at chip level
``sva/engine_sva.f`` and ``sva/wrapper_sva.f``, from random initial state)
and on Icarus Verilog (from X), on fixed seeds (``+seed``).

Testbench parts
---------------

All live in ``tb/tap/``.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - part
     - role
   * - ``tap_tb_pkg.sv``
     - the 16 states of IEEE 1149.1 and their next state for each TMS value
       (the standard's state diagram), and the first TMS bit of a shortest
       path between two states
   * - ``tap_pin_driver.sv``
     - the tester: drives TCK, TMS, TDI and TRST_N from ``clk``, pins
       changing 1 ns after a rising edge; each TCK phase lasts
       ``phase_min`` clocks or a number drawn in
       ``[phase_min, phase_max]``; TMS and TDI change with the falling TCK
       edge and TDO is strobed at the end of the high phase, just before the
       next falling edge (the specification's tester strobe at clk / 4),
       or, as an option, just before the rising edge (a probe or the next
       device of a board chain); fixed low and high phases for an asymmetric
       TCK; as options TMS and TDI random from one clock after each rising
       TCK edge to the falling edge and from the falling edge to the rising
       edge, where they take their values (the chapter's pin window); tasks for
       one TCK cycle, a path to a state, five TMS-high TCKs, a TRST_N pulse
       and IR and DR scans of up to 512 bits, optionally through Pause-xR
   * - ``tap_ref_model.sv``
     - the reference model of the TAP chapter, clock for clock: the reset
       synchroniser, the four-bit synchroniser and the TCK and TRST_N flops of
       the clock before, rising and falling strobes, the reset condition, the
       controller, the IR (capture 0...01, update at F in Update-IR, IDCODE at
       every edge in Test-Logic-Reset), BYPASS, IDCODE and CTL_ACCESS, the
       TDO and enable flops, the WSC and pad-register enables and serial data
       (``wsi_o`` loading TDI under WIR_SCAN and WDR_SCAN only,
       ``bsr_si_o`` under SAMPLE/PRELOAD and EXTEST only), and the bridge
       (the step count since Capture-DR, saturating at 46; issue at F after
       46 steps or more, a request of fewer steps dropped with SHORT, busy
       or not; acceptance, end by ACK, ERR (both flags when together, read
       data as for an ACK) or the 256-clock limit, refusal while busy, the
       captured status with REFUSED and SHORT). It compares every output of
       the TAP with its own at every falling clk edge (``wsi_o`` and
       ``bsr_si_o`` from their first load on, the request fields
       ``ctl_we_o``, ``ctl_adr_o``, ``ctl_sel_o`` and ``ctl_dat_o``, reads
       included, from the first issue on); in the unit test also the
       controller's state register with its own state, through the state
       codes of the chapter's controller table
   * - ``tb/common/wb_pattern_mem.sv``
     - reused as the bridge's Wishbone slave in the unit test (writes
       allowed, latency, STALL, ERR and no answer at an address); its
       protocol checks stop the test on a master fault
   * - ``model/herd_tam_tap_model.py``
     - the state diagram in Python and the transition tour: for each of the
       32 transitions, replays that reach its source from any state (five
       TMS-high TCKs, an IR load of SAMPLE/PRELOAD, EXTEST or WIR_SCAN,
       optionally a pass through Test-Logic-Reset so that an Update-IR would
       show), take it, then run a suffix; the suffixes are chosen so that,
       on what the pins and enables show (WRSTN, the TDO enable, the IR's
       TDO bits, the DR enables, the instruction after an update), the
       target state differs from every wrong target the pins can tell apart
       at all. It writes ``tour.hex`` into the run folder
   * - ``model/herd_tam_tap_gen.py``
     - the chip-level command stream and pattern memory image from a case
       file (``tests/cases/tap_chip*.case``); the engine's expected results
       (contexts, fail map, run time) come from ``model/herd_tam_model.py``
       (``PatternSet``, ``Context``, ``wir_bits``, ``run_time``)

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 18 20 62

   * - test
     - parameters
     - what it checks
   * - ``tap_unit``, ``tap_unit_seed5``
     - ``IR_W`` 4, default IDCODE; seeds 1 and 5
     - see the phases below
   * - ``tap_unit_ir3``
     - ``IR_W`` 3, IDCODE 0x2ABCD0F3
     - the same at the short end of ``IR_W`` (CTL_ACCESS is 3'b110, BYPASS
       3'b111)
   * - ``tap_unit_ir8``
     - ``IR_W`` 8
     - the same at the long end: all 256 opcodes
   * - ``tap_unit_pin_window``
     - ``IR_W`` 4; seed 7
     - every phase below with TMS and TDI valid only in the chapter's
       window, from each rising TCK pin edge (changing with it) to one clk
       period after it, random from then to the rising edge after
   * - ``tap_unit_bridge_edges``
     - ``IR_W`` 4; seed 21
     - the bridge at the edges of its table, the bench answering in the
       slave's place: a read's ACK at the very edge of the next scan's
       falling step in Update-DR (that request refused, REFUSED and the read
       data captured next, one cycle on the bus); an ACK at the rising step
       that leaves Capture-DR (BUSY, not DONE, captured; DONE and ACK at the
       next scan); STALL for the whole limit (TIMEOUT; STB and CYC high for
       exactly 256 clocks); an ACK while the request is still stalled (ends
       with ACK, STB and CYC low at once); an ACK held high from before the
       issue (ignored with CYC low, taken at the first edge after the issue:
       CYC high one clock); TRST_N falling with the TCK pin in Update-DR (no
       transfer, Test-Logic-Reset, the bridge's status kept)
   * - ``tap_unit_beyond_model``, ``tap_unit_beyond_model_ir3``
     - ``IR_W`` 4 and 3 (IDCODE 0x2ABCD0F3); seeds 11, 13
     - with the model compared at every clock (the chapter defines its
       steps per clk edge, so beyond the limit too the TAP's steps,
       registers, enables, bridge and TDO, an external chain's tail as it
       stands at the falling step, follow it): a CTL_ACCESS write and read
       at TCK phases of 1 clock and of 1 or 2 (a slave with latency 1 to 20
       and 20 % STALL), each checked by a status scan at the limit (read
       data, the slave's memory, four transfers issued); then 800 TCKs each
       with phases of 1 clock, of 1 or 2 and of 1 to 3, random TMS and TDI
       (random requests, those of scans shorter than 46 steps dropped with
       SHORT) and an occasional TRST_N; then five TMS-high TCKs at the limit
       and IDCODE
   * - ``tap_unit_short_scan``, ``tap_unit_short_scan_ir3``
     - ``IR_W`` 4, and 3 with IDCODE 0x2ABCD0F3; seeds 23, 29
     - CTL_ACCESS scans against the step count, each short scan's TDO bits
       checked as the captured status (a status read may shift only the
       bits it needs), no cycle on the bus and the model's count of dropped
       requests, then SHORT read by the next status scan and cleared by the
       one after: 0 steps (straight and through Pause-DR) and 1, 45 steps
       with status 0 (nothing); 1, 2, 3, 4, 14 and 45 steps (also through
       Pause-DR) with DONE, ACK, ERR, TIMEOUT, RDATA[0] and RDATA[31] 1 in
       REQ's position (SHORT); 2, 3, 10 and 45 steps with a 0 there (ACK,
       ERR, a reserved bit, RDATA[31]: nothing); 7 steps after a short scan
       (SHORT captured in REQ's position: SHORT again); writes in 46, 47,
       60, 100 and 300 steps and in 46 and 60 through Pause-DR (the last 46
       bits, padding with a decoy REQ of 1 ahead: one cycle, the write in the
       slave, TDO the status then the padding 46 steps later, read back);
       while a read is outstanding (latency 200) scans of 5 and 7 steps
       (BUSY, then SHORT in REQ's position) and an 8-step status read (BUSY
       and SHORT): SHORT, never REFUSED, the read completes with its data,
       one cycle; a request refused while busy, then 6 steps (REFUSED in
       REQ's position): SHORT set, REFUSED not set again, the refused write
       not performed; five TMS-high TCKs after one shifting step with DONE 1
       (SHORT) and after 45 (the 46th, leaving Shift-DR, issues the write);
       TRST_N after 30 steps, then 20 steps with RDATA[6] 1 (SHORT: the
       count restarted at the capture), ``rst_n`` after 30 steps, then 20
       (nothing) and a 46-step write; ACK and ERR together in the clock of
       a read's and a write's request and after a stalled read: DONE, ACK
       and ERR, the read data of the read, 0 after the write
   * - ``tap_unit_rise_strobe``
     - ``IR_W`` 4; seed 17
     - TDO taken just before the rising TCK edge with 4 clocks low and 2
       high (the chapter's figure for such a receiver): IDCODE, the opcode
       phase (every register's length and capture value), WIR_SCAN and
       WDR_SCAN scans of the wrapper chain, SAMPLE/PRELOAD and EXTEST scans
       of the pad register, a bridge write and read
   * - ``tap_chip``
     - chip defaults (16 tiles, ``TAM_W`` 8), 64 exposed cells, 3 patterns,
       TCK at the limit
     - from the pins only: the engine's ID read through CTL_ACCESS;
       WSC_SEL.EXTERNAL written and read back, STATUS.WSC_EXT; per-tile
       opcodes (defined and undefined) loaded through WIR_SCAN and read back
       by the next scan, port-level mode check of every wrapper; INTEST
       everywhere, read back; a run programmed through CTL_ACCESS (PAT_BASE,
       PAT_COUNT, SHIFT_BEATS, RUN_MODE, TILE_MASK, ERROR and IRQ_STATUS
       cleared, START), STATUS polled to the end; STATUS, ERROR,
       IRQ_STATUS, RUN_CYCLES equal to the run-time formula, STALL_CYCLES,
       the fail, done, active and abort maps and every tile's DIAG_CTX0 and
       DIAG_CTX1 against the model, with four faulty tiles; then TRST_N after
       a random number of shifts of a WIR scan loading EXTEST and BYPASS:
       WRSTN low at the wrappers, every wrapper NORMAL at its ports and in a
       readback, IDCODE, WSC_SEL still 1; INTEST reloaded and a second run
       (one tile inactive, three faulty) checked the same way. Every clock:
       ``ext_wso_o`` equals the chain's return, the excluded ports pass
       through, and the TAP matches its model
   * - ``tap_chip_n4``
     - ``N_TILES`` 4, ``TAM_W`` 3, ``CHAIN_LEN`` 50, ``TAM_LATENCY`` 1, 50
       exposed cells, 4 patterns, TCK phases drawn from 2 to 5 clocks
     - the same sequence at a small chip and a slower, irregular TCK
   * - ``tap_alone``
     - three wrappers, ``TAM_W`` 3, ``IN_W`` 6, ``OUT_W`` 5, one excluded bit
       on each side, nonzero safe values; no engine
     - ``wsc_o`` to every wrapper, ``wsi_o`` to wrapper 0, the last WSO to
       ``wso_i``: IDCODE; per-wrapper and random opcodes through WIR_SCAN,
       read back, the wrappers' ports checked for each instruction; the WBY
       chain in NORMAL through WDR_SCAN (three captured zeros, then TDI);
       EXTEST everywhere and three serial EXTEST scans through WDR_SCAN with
       a pause in the middle: the captured tile inputs and the output cells'
       shift stages on TDO in the specification's order (segment 0 head to
       segment ``TAM_W - 1`` tail in each wrapper, wrapper 0 first from
       TDI), the tile outputs from the update stages after Update-DR, the
       core inputs at their safe values; TRST_N in a WIR shift: every wrapper
       NORMAL, IDCODE

Phases of the unit test (``tap_unit``, ``tap_unit_seed5``, ``tap_unit_ir3``,
``tap_unit_ir8`` and ``tap_unit_pin_window`` run all of them, in this order; the
reference model compares every output at every clock throughout, and
monitors fail on an unknown output, an enable longer than one clock, two of
capture, shift and update together, TDO not 0 while disabled, STB without
CYC). In every ``tap_unit*`` test, from the first reset on, the TAP's inputs
(``wso_i``, ``bsr_so_i``, ``ctl_dat_i``, ``ctl_ack_i``, ``ctl_err_i``,
``ctl_stall_i``) arrive half a clock after the edge that launched them, and
step monitors, on also beyond the TCK limit, take the rising and falling
steps and the reset condition from the model's decode of the pins: no
output changes between clk edges (every output a flop); TDO and its enable
change only at a falling step or under the reset condition; capture and
shift enables follow a rising step, update enables a falling one; ``wsi_o``
and ``bsr_si_o`` change only with their shift enable; ``select_wir``,
``bsr_select_o`` and ``bsr_extest_o`` change only at a falling step or in
Test-Logic-Reset; CYC rises only at a falling step and the request fields
change only at that issue edge:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - phase
     - what it checks
   * - reset routes
     - outputs after ``rst_n``; IDCODE read (32 bits, then TDI behind it)
       after ``rst_n``, after TRST_N and after five TMS-high TCKs, WRSTN low
       after each
   * - opcodes
     - IR capture 0...01 and TDI behind it; every opcode of ``IR_W`` bits
       loaded, its decode (pad selects, ``select_wir``) and the length and
       capture value of its register: BYPASS one bit capturing 0 (a one-bit
       delay) for every undefined opcode, IDCODE 32 bits, CTL_ACCESS 46,
       the wrapper chain and the pad register
   * - transition tour
     - ``tour.hex`` replayed twice, TCK at the limit and with phases drawn
       from 2 to 5 clocks; with the state register compared at every clock
       (in every phase), the two transitions whose wrong target the pins
       cannot show (Test-Logic-Reset to Run-Test/Idle against Update-DR
       under IDCODE, Update-IR to Run-Test/Idle against staying) are
       checked too
   * - WSC hand-over
     - WIR_SCAN and WDR_SCAN scans of a 12-bit behavioural wrapper chain,
       with and without a pause: one CaptureWR, one ShiftWR per bit and one
       UpdateWR per scan, ``select_wir`` from the instruction, the chain
       updated with TDI and TDO showing the chain's capture, at least three
       idle clocks between strobes at clk / 4; then the specification's
       two-bit example clock by clock: CaptureWR and ShiftWR in the clock
       after edge S + 2 of the rising TCK pin (S the first clk edge after
       it), UpdateWR in the clock after S + 2 of the falling pin in
       Update-DR, for every strobe of the phase; then the same example
       against the chapter's waveform, clock after edge 0 to clock after
       edge 20, for WIR_SCAN and WDR_SCAN: CaptureWR, ShiftWR, UpdateWR,
       WSI, WSO, the TDO enable and TDO, ``select_wir``, WRSTN, the pad
       enables 0
   * - pad register port
     - SAMPLE/PRELOAD and EXTEST scans of a 10-bit pad register with a
       pause: ``bsr_select_o``, ``bsr_extest_o``, one capture, one shift per
       bit, one update, TDO from ``bsr_so_i``, each enable's clock against
       the pin edges; the chapter's scan example clock by clock on the pad
       port under both instructions (enables, ``bsr_si_o``, ``bsr_so_i``,
       TDO, the WSC strobes 0); both selects 0 under IDCODE
   * - bridge
     - status 0 out of reset; a write (data in the slave), a read, a write
       with byte enables 0101 and its readback; ERR on a read and on a
       write; ACK at issue + 256 (latency 255) ends normally; latency 256
       ends with TIMEOUT; no answer at all: BUSY captured, a second request
       refused (REFUSED captured while still busy, the refused transfer never
       on the bus, not performed), TIMEOUT at the limit, REFUSED cleared by
       the capture; six writes and reads with 60 % STALL and latency 1 to
       12; the bench answering in the slave's place: a read's ACK and a
       write's ERR in the clock that presents the request (accepted and
       ended at one edge, CYC high one clock), stray ACK and ERR with CYC
       low leaving the last status and read data alone; a read across
       TRST_N completes; ``rst_n`` in a transfer leaves the bridge idle with
       status 0
   * - resets in a shift
     - TRST_N in an IDCODE shift, five TMS-high TCKs in a WIR shift (through
       Update-DR, as the graph says), TRST_N in an IR shift, ``rst_n`` in a
       wrapper-chain shift: IDCODE after each; ``rst_n`` released with TCK
       high gives no rising strobe
   * - random walk
     - 3,000 TCKs of random TMS (30 % high) and TDI with phases drawn from 2
       to 6 clocks and an occasional TRST_N: random opcodes, random bridge
       requests (a slave with latency 1 to 20 and 20 % STALL; those of scans
       shorter than 46 steps dropped with SHORT, as the model says), pauses
   * - TCK beyond the limit
     - 400 TCKs with phases of 1 clock, then 400 with phases of 1 or 2
       clocks (TDI 0, so that no IR load reaches CTL_ACCESS): the model
       comparison is off, the monitors stay on; then five TMS-high TCKs (or
       TRST_N) at the limit: WRSTN low, TDO disabled, IDCODE read with the
       model back on

Bound checker
-------------

Besides the chapter's list (Bound assertions), ``sva/herd_tam_tap_sva.sv``
decodes the steps from the synchronised pins itself (rising and falling
strobes, the reset condition, the CTL_ACCESS step count since Capture-DR,
saturating at 46) and checks at every clock: TDO and its enable change only
after a falling step or under the reset condition; the instruction selects
and ``select_wir``, ``bsr_select_o``, ``bsr_extest_o`` only after the
falling step in Update-IR or in Test-Logic-Reset; ``wsi_o`` and
``bsr_si_o`` only after a shifting step under their instructions, and then
to the synchronised TDI; CYC rises only after the falling step in Update-DR
under CTL_ACCESS with 46 steps counted; the request fields change only at
such a step with the bridge idle, and only with CYC rising. Each was seen
to fire on a one-line fault in a copy of the RTL, run on Verilator (the
test named failed each time):

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - fault
     - test
     - assertions that fired
   * - TDO flops loaded at every clock
     - ``tap_unit``
     - ``a_tdo_changes_at_fall``
   * - IR selects also loaded at each Shift-IR step
     - ``tap_unit``
     - ``a_sel_changes_at_update_ir``
   * - an issue without the full step count
     - ``tap_unit_short_scan``
     - ``a_cyc_rises_at_issue``, ``a_request_changes_at_issue``
   * - full step count at 45
     - ``tap_unit_short_scan``
     - ``a_cyc_rises_at_issue``, ``a_request_changes_at_issue``
   * - ``wsi_o`` loaded at every Shift-DR step
     - ``tap_unit``
     - ``a_wsi_changes_at_shift``
   * - ``bsr_si_o`` loaded at every Shift-DR step
     - ``tap_unit``
     - ``a_bsr_si_changes_at_shift``
   * - ``wsi_o`` loads inverted TDI
     - ``tap_unit``
     - ``a_wsi_loads_tdi``
   * - ``bsr_si_o`` loads inverted TDI
     - ``tap_unit``
     - ``a_bsr_si_loads_tdi``
   * - request fields loaded at every Update-DR with the bridge idle
     - ``tap_unit_short_scan``
     - ``a_request_changes_at_issue``, ``a_request_changes_with_cyc``
   * - request fields also loaded at a refusal
     - ``tap_unit``
     - ``a_request_changes_at_issue``, ``a_request_changes_with_cyc``,
       ``a_request_stable``

Four more faults are caught by ``tap_unit_short_scan`` through the model
and the status checks, with no assertion firing: a step count that does not
restart at Capture-DR, SHORT set by a short scan with REQ = 0, SHORT not
cleared by a capture, and read data dropped when ERR comes with ACK.
