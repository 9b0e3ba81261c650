Engine unit tests
=================

Each engine unit is tested alone in ``tb/unit/``, against small behavioural
models of its neighbours written from the specification's "Engine unit
ports", "Internal interfaces", "Timing" and "Registers" sections; the
sequencer is tested in the whole engine. Expected values come from the
benches' own scoreboards, never from the RTL. The lines are in
``tests/unit_engine.tests``; every test uses fixed seeds (``+seed``, default
1), has a clock watchdog and runs on both simulators. Verilator runs add the
unit's bound checker (``sva/herd_tam_<unit>_sva.sv``, or ``sva/engine_sva.f``
for the engine).

Shared Wishbone models
----------------------

Both live in ``tb/common/`` and are used by the unit and top-level benches.
Their outputs change only at the rising edge (nonblocking assignments) and
their inputs are sampled there, so they do not race the RTL.

``wb_pattern_mem #(WORDS = 65536)`` is a Wishbone B4 pipelined read slave
(ports ``clk``, ``rst_n``, ``cyc_i``, ``stb_i``, ``we_i``, ``adr_i`` byte
address, ``sel_i``, ``dat_i``, ``dat_o``, ``ack_o``, ``err_o``, ``stall_o``)
with in-order responses. The bench sets its variables hierarchically:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - variable
     - meaning
   * - ``latency_min``, ``latency_max``
     - read latency (clocks from the accepting edge to the edge that samples
       ACK, at least 1), drawn with ``$urandom`` per request; default 1, 1
   * - ``stall_pct``
     - 0 to 100: chance of STALL in each clock
   * - ``err_en``, ``err_addr``
     - ERR instead of ACK for that byte address
   * - ``hang_en``, ``hang_addr``
     - never answer that address (and, in order, nothing after it)
   * - ``base``
     - byte address of word 0; word index = (address - base) / 4
   * - ``quiet``
     - 1: count protocol violations without printing or stopping
   * - ``allow_write``
     - 1: accept writes (byte enables honoured); otherwise a write is a
       violation

Tasks and functions: ``load(path)`` (``$readmemh``), ``write_word``,
``read_word``, ``clear_counters``. Counters: ``accepted_count``,
``ack_count``, ``err_count``, ``outstanding``, ``max_outstanding``,
``dropped_count``, ``out_of_range_count``, ``violation_count``,
``first_accept_cycle``, ``last_accept_cycle``, ``last_accept_time``,
``last_accept_addr``. Checks ("TEST FAILED: wb_pattern_mem: ..." and
``$fatal`` unless ``quiet``): STB with CYC low, ADR, WE or STB changing while
stalled, unknown CYC, STB or ADR, writes, more than 64 outstanding. When CYC
falls every outstanding request is dropped, and ACK and ERR are gated by CYC.

``wb_host`` is a Wishbone B4 pipelined master for the control slave (ports
``clk``, ``rst_n``, ``cyc_o``, ``stb_o``, ``we_o``, ``adr_o[7:0]``,
``dat_o``, ``sel_o``, ``dat_i``, ``ack_i``, ``err_i``, ``stall_i``). Tasks:
``write(adr, data, err)``, ``write_sel(adr, data, sel, err)``,
``read(adr, data, err)``, ``read_burst(adr, count, stride)``,
``write_read(wadr, wdata, radr, rdata, werr, rerr)`` and the general
``burst(count)``, which issues ``burst_we/adr/wdata/sel[0..count-1]`` in
consecutive clocks (holding a stalled request) and returns
``burst_rdata``, ``burst_err``, ``burst_accept_edge`` and
``burst_response_edge``. ``edge_count`` numbers the rising edges after reset;
``last_accept_edge``, ``last_latency`` and ``last_stall_cycles`` describe the
last access. A watchdog (``timeout_cycles``, default 1000) fails the test on
a missing ACK or ERR, or, with ``timeout_fatal`` = 0, returns ``err`` = 1. A
monitor fails on ACK or ERR without an outstanding request and on ACK with
ERR.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 18 57 25

   * - test (bench)
     - what it checks
     - configurations
   * - ``engine_regs`` (``tb_regs``)
     - reset value and access type of every register; byte enables on every
       RW register; sub-word addresses; ERR (one clock later) on every
       unlisted word offset 0x00 to 0xFC, read and write, with no effect;
       ACK exactly one clock after accept; back-to-back pipelined reads of
       all registers and mixed write/read bursts (a read right after a write
       sees the new value); DIAG_INDEX write stalls the next access exactly
       one clock and the window shows the new tile; DIAG_CTX reads 0 while a
       run is busy; write-one-to-clear and byte 0 enable of ERROR and
       IRQ_STATUS.DONE; IRQ_STATUS.ERROR read-only; ``irq_o`` for every
       enable; START refused while a run or serial command is busy
       (START_BUSY), with an empty mask (also mask bits only above N_TILES),
       PAT_COUNT 0 or SHIFT_BEATS 0 (START_CONFIG), STATUS unchanged; legal
       START pulse one clock after accept with the configuration; RUN_BUSY
       reads 1 in the clock after the START accept edge and a back-to-back
       second START is refused; START without byte 0 does nothing; RUN_END,
       ABORTED and cause set at the run end and cleared by START; ABORT and
       SOFT_RESET pulses; DIAG_CTX0/1 read back to back across a run's end
       edge (the request right after it in every position, the checker's
       read port returning 0 or junk while busy): reads up to the end edge
       give 0, the clock after it is stalled exactly once, later reads give
       the context the run left, never 0; SOFT_RESET while a run is busy
       (drains of 1, TL + 2 and 6 clocks): ``regs_run_abort_o`` in the
       clock after the accept, ``regs_soft_reset_o`` once, in one of the two
       clocks after the end edge, none before; SOFT_RESET while idle and in
       a serial command: pulse in the clock after the accept; STATUS read
       every clock behind the SOFT_RESET: SER_BUSY 1 from the clock after
       the accept to the end of the WRSTN pulse, RUN_BUSY 1 up to the end
       edge; SER_CMD and START accepted in that window (before and after the
       end edge, at each of the window's clocks while idle) refused with
       SER_REFUSED or START_BUSY and no pulse; SER_CMD fields, start pulse
       and SER_BUSY; SER_CMD
       refused with OP 3, while busy, while a run is busy, while WSC_SEL is
       external; WSC_SEL change refused while busy, same value allowed; pin
       reset in operation restores every reset value. Fail walk and stop on
       fail: FAIL_SKIP (0x3C, [15:0]), RUN_MODE.STOP_ON_FAIL ([1]),
       DIAG_CTX2 (0x7C, first_valid, 0 while busy), STOP_MAP0/1 (0x90,
       0x94, live) and STATUS.STOPPED ([8]) in the reset, access-type,
       unmapped-offset, burst and pin-reset checks above; every byte-enable
       pattern on FAIL_SKIP and RUN_MODE, bits above [15:0] and [1:0] read
       0, sub-word addresses; ``regs_cfg_o.fail_skip`` and ``stop_on_fail``
       live and in the start pulse (written during a run: live at once,
       taken by the next START); DIAG_CTX2 among the reads across a run's
       end edge; a stopped run's end: STATUS RUN_END and STOPPED with
       ABORTED and ABORT_CAUSE 0, no error bit, IRQ_STATUS.DONE and
       ``irq_o`` as for a normal end, STOPPED kept by a refused START and
       cleared by a legal one, a stopped run after an aborted one and the
       reverse. The sequencer model holds its aborted and stopped outcome
       flops from the end edge to the next start pulse
     - N 16 / W 8 / L 256 / TL 0; N 64 / W 3 / L 100 / TL 2; N 4 / W 1 /
       L 15 / TL 3
   * - ``engine_fetch`` (``tb_fetch``)
     - records in order and complete against the memory image; no lost slot
       for fixed latencies 1 to N_TILES-2 and random latency within the
       bound, with a sequencer model popping at E0+N+1 and every beat; first
       request accepted in the clock after the start pulse; no request past
       the last record, addresses base + 4 i; outstanding plus FIFO never
       above 4; CYC only with a request outstanding or presented, released
       when the FIFO is full and at the end; random STALL up to 70 % and
       latency beyond the bound (stalls allowed, data still right); ERR at
       record 0, 3 and 7: ``fetch_err_o`` in the clock after, CYC low in the
       clock after, failing address, no later request, injected late ACKs
       ignored, FIFO emptied by stop, address cleared by the next start;
       timeout 1, 25 and 300 clocks (pulse exactly one clock after the count
       of clocks without ACK reaches FETCH_TIMEOUT), timeout 0 is off; stop
       in the middle with requests outstanding, then a correct run; ERR
       against the timeout: FETCH_TIMEOUT T = 1, 2, 3, 7 and N + 2, ERR
       after a fixed latency of T - 2 to T + 1 clocks at record 0 (CYC just
       raised by the start) and at record 4 (CYC raised again by one pop of
       a full FIFO): ERR in or before the clock where the count reaches T
       gives ``fetch_err_o`` alone, latency T or more ``fetch_timeout_o``
       alone, each at its exact edge, never both, with the record's failing
       address; failing address 0 in and out of the first reset, after a pin
       reset that follows an ERR, and after pin resets in the middle of a
       fetch (requests outstanding, with STALL, with a hung record), every
       output idle in and after the reset, then a correct run
     - N 16; N 4 (seed 7)
   * - ``engine_serial`` (``tb_serial``)
     - against a daisy chain of N wrapper stages built in the bench from the
       WIR and WBY rules (not the wrapper RTL): exact WSC/WSI sequence of
       each command, contiguous, busy from the edge ending the start pulse to
       the edge ending the last action; broadcast of every defined and some
       undefined opcodes into every tile; chain-long per-tile WIR loads in
       commands of up to 32 bits (capture first, update last) with the
       specification's bit mapping, capture reading back the previous
       opcodes; scans without update or capture; WBY scans with and without
       capture in NORMAL and BYPASS; SER_DOUT with the bits above LENGTH 0;
       wrapper reset (WRSTN low 2 clocks); soft reset in the middle of a
       broadcast, a scan and a wrapper reset, and while idle (no further
       action, WRSTN low 2 clocks starting the clock after, every wrapper
       NORMAL, next command correct); pin reset mid-broadcast (WRSTN low in
       reset); external WSC and WSI passed through, ``ext_wso_o`` = WSO,
       WRSTN the AND of both sources, external source ignored while internal
     - N 16, 4, 64
   * - ``engine_checker`` (``tb_checker``)
     - slots and WPO samples driven every clock as the TAM port would,
       round-robin over the tiles, random junk in invalid slots and in lanes
       at or above TAM_W; scoreboard of the merge rule (first fail fields,
       union, saturating count) with random fail injection, inactive tiles,
       capture and update slots that must not compare, stalls at beat
       boundaries; fail, active, done and abort maps checked every clock;
       every context through the diagnosis port after each run (two edges
       after the index change) and with DIAG_INDEX held over a run; START
       clears contexts and maps; saturation of ``fail_count`` at 0xFFFF by
       68,000 failing visits of one tile at N_TILES = 4. Fail walk: the
       merge model takes the FAIL_SKIP value latched at START (the bench
       changes it right after the start pulse) and records a failing compare
       when nothing is recorded and the old count equals it; random runs
       with FAIL_SKIP 0, small and random values, the last four with no
       stall (every tile read again N_TILES clocks after its write, at
       N_TILES = 4 the shortest revisit the specification allows) and 60 to
       100 % failing compares; two stored streams (inward with stalls,
       outward without) replayed with FAIL_SKIP = 0, 1, 2, ... up to one
       beyond the most fails of any tile, then 0x8000 and 0xFFFF, checked
       against a list of every tile's failing compares in issue order taken
       from the stream (not from the merge model): the (FAIL_SKIP + 1)-th
       fail recorded with first_valid, or nothing recorded with the count
       and union of all fails; saturation with FAIL_SKIP = 0xFFFF: recorded
       at the 65,536th fail and never again, a tile with exactly 65,536
       fails recorded at its last, one with 65,535 reads count 0xFFFF with
       nothing recorded. Stop on fail: ``chk_seq_fail_o`` against the
       compare of the current slot in every clock; the stop map set to the
       active map at the end of a stopped run, no done or abort bit, cleared
       by START; the aborted and stopped outcome flops rise before the end
       edge and stay high until the next start, and only the end edge moves
       the maps
     - N 16 / W 8; N 4 / W 5 (saturation); N 64 / W 1
   * - ``engine_seq`` (``tb_engine_seq``)
     - the whole engine with the pattern memory, the host and a WPO model
       that returns each active tile's expected value (junk on masked
       lanes): strobes to tiles 0..N-1 round-robin one per clock with the
       right beat kinds (inward, outward), WPI equal to the beat's stimulus
       and changing only with the first slot of a shift beat, no strobe while
       idle, in the prefill window (first strobe at E0+N+2) or in a stall,
       stalls only before the first slot of a shift beat; exact run length
       from the START accept edge to the edge where ``irq_o`` rises, equal
       to RUN_CYCLES, N*P*(L+1)+N+TL+3 inward and N*P*(L+2)+N+TL+3 outward,
       plus STALL_CYCLES with a slow fetch; every record fetched once;
       status, maps and interrupt status at the end; software abort in the
       prefill, issue and stall phases, at the last slot's issue edge (that
       slot does not issue) and after it (ignored, the run completes); START
       refused with an empty mask, mask bits only above N_TILES, PAT_COUNT 0,
       SHIFT_BEATS 0 (no fetch, no strobe, STATUS unchanged), while a serial
       command is busy and while a run is busy (the run completes unchanged);
       diagnosis right after the run end: one tile's WPO inverted from a
       random record on, DIAG_CTX0/1 read in a back-to-back burst whose
       request k (k = 0 to 3) is presented in the clock after the end edge,
       and once by a host that waits for ``irq_o``: reads up to the end edge
       give 0, none is accepted in the clock after it, later ones give the
       context of the bench's merge model (first failing pattern, beat and
       mask, union, count); ``ctl_stall_o`` high in exactly that one clock
       over the run; fail, done map and STATUS, a passing tile's context 0;
       fetch aborts: a hung record with FETCH_TIMEOUT on (record 0, records
       in the middle with and without a stall before the abort, a partial
       mask, FETCH_TIMEOUT 1) and ERR (record 0, in the middle, with the
       timeout on), and ERR at record 0 one clock before, in and after the
       clock where the timeout count reaches the limit: STATUS aborted with
       cause 2 or 1, only that cause's ERROR bit, IRQ_STATUS, FAIL_ADDR the
       record's address, ABORT_MAP = ACTIVE_MAP, DONE_MAP and FAIL_MAP 0,
       CYC low in the clock after and no later request, the strobes that
       issued before the abort edge Ax (the edge after the one that samples
       ERR, or after the one ending the clock in which the pattern bus's
       count reaches FETCH_TIMEOUT; for record 0 that edge is also checked
       against E0 + 2), the run end (``irq_o``) at Ax + TAM_LATENCY + 2,
       RUN_CYCLES, STALL_CYCLES; pin reset after a fetch-aborted run and in
       the middle of a slow-fetch run with every RW register, the error
       bits, the counters and the maps away from reset: WRSTN low, no strobe
       and no pattern request in reset, then every register of the map reads
       its reset value (SHIFT_BEATS ceil(CHAIN_LEN / TAM_W), CONFIG the
       parameters, ID, all others 0), ``irq_o`` low, WSC idle, the engine
       idle for 3 N clocks, and the next run correct. Stop on fail, with
       single failing beats injected on chosen tiles and records: the first
       failing compare at the run's first slot, at its last shift slot, at
       the latest slot whose stop edge is the last slot's issue edge (where
       that slot is a shift slot), in the middle with a second failing tile
       in the last drained slot and a third in the first slot not issued
       (FAIL_SKIP 0 and 1), behind a failing inactive tile, outward, with
       the bit set or cleared during the run (the START value counts), with
       a slow fetch, at the last tile of the first beat, at the last shift
       slot before a capture beat (the drained slots are captures), at the
       first slot of the second pattern, at tile 0 of the last pattern's
       last shift beat, and six runs (four at 64 tiles) of random failing
       beats (random FAIL_SKIP, mask, stop bit, inward and outward): the
       strobes up to the stop edge S = If + 2 + TL and none after, the end
       edge (``irq_o``) at Es = S + TL + 2 = If + 2 TL + 4 and RUN_CYCLES =
       N + k + 2 TL + 5, STALL_CYCLES (0 within the latency bound; S - I0
       minus the issued slots with a slow fetch), STATUS RUN_END, STOPPED
       and ANY_FAIL with ABORTED and cause 0, no error bit, IRQ_STATUS.DONE,
       FAIL_ADDR 0, STOP_MAP = ACTIVE_MAP, DONE_MAP = ABORT_MAP = 0, the
       fail map and every context (DIAG_CTX0/1/2) of the bench's merge
       model over the issued slots, ``ctl_stall_o`` once, in the clock after
       the end edge; pattern CYC low in every clock from the one ending at
       S + 2 until the bench has read the registers after the end, and no
       request accepted after S + 1 (after an abort that wins, the same from
       Ax); a failing compare too late to stop (N 4 / TL 3, last shift slot)
       completes normally with the fail; an abort taken at S - 1 or S wins
       (aborted, cause 3, abort map), one taken at any edge from S + 1 to
       the end edge Es is ignored (stopped); a START that reaches the
       engine at S up to S + TL + 1 is refused (START_BUSY, IRQ_STATUS.ERROR)
       and the run ends stopped as without it; fetch faults at S - 1 and S
       at a fixed read latency: ERR sampled at S - 1 aborts at S (cause 1,
       FETCH_ERR, FAIL_ADDR the record's address, abort map, CYC low in the
       clock after the ERR, no later request), ERR sampled at S leaves the
       run stopped with FETCH_ERR and IRQ_STATUS.ERROR set; a record
       requested at least three clocks before S and needed only after it
       never answers: with the timeout off the run stops as usual, with
       FETCH_TIMEOUT at the pattern bus's count of clocks without a
       response in the clock ending at S - 1 it aborts at S (cause 2,
       FETCH_TIMEOUT, FAIL_ADDR the hung record), at the count in the clock
       ending at S the run stops with FETCH_TIMEOUT set, at one more (the
       count reaches it in the clock ending at S + 1, CYC still high, no
       response) or two more (it would in the clock ending at S + 2, CYC
       low) the run stops with no error bit and FAIL_ADDR 0; runs with no
       failing compare and the bit set take exactly the normal time
       (inward, outward with a partial mask, and inward with a slow fetch:
       plus STALL_CYCLES). Stop around a stall of the issue stage, with a
       record (pattern 1, shift beat 2) that the pattern memory holds back
       and answers at a chosen edge, the issue edges modelled from the ACK
       edges on the pattern bus: S at the stall's first clock (held through
       the run's end, or for that clock only), S inside a stall that began at
       If + 1 and at its last clock, one lost slot at each edge If + 1 to
       If + 1 + TL (at the last the record is usable at S, where the stop
       wins), three lost slots before If: every strobe at its modelled edge,
       S = If + 2 + TL, the end edge, RUN_CYCLES = N + k + 2 TL + 5 plus the
       stall clocks before If, STALL_CYCLES the lost slots before S, status,
       maps, contexts and the pattern bus as above, and the held record's ACK
       at the intended edge. SOFT_RESET taken at S (aborted, cause 3) and at
       each edge S + 1 to Es (the run ends stopped, every register as after
       a stop): WRSTN high up to the end edge, then low for exactly
       WRSTN_CLOCKS clocks from the clock ending at Es + 2 or Es + 3. Pin
       reset asserted in each clock of the drain (ending at S + 1 to Es): up
       to it the strobes of the slots issued before S only and CYC low from
       the clock ending at S + 2, no end; WRSTN low and no strobe or request
       in reset; then every register at its reset value, 3 N idle clocks and
       a stopped run checked in full. A fetch ERR sampled at S + 1: the run
       ends stopped with no error bit and FAIL_ADDR 0;
       after an ERR or a timeout at S, FAIL_ADDR is the failing request's
       address. Fail walk through the engine: one tile failing
       in four beats, another in two, reruns with FAIL_SKIP 0 to 5 (0, 1, 2
       and 5 at 64 tiles, whose stop runs have two patterns instead of
       three), then FAIL_SKIP 0xFFFF (nothing recorded, first_valid 0, count
       and union of every fail)
     - N 16 / W 8 / L 256 / TL 0; N 4; N 4 / W 3 / L 15 / TL 2;
       N 4 / TL 3; N 64 / TL 3

Decisions where the specification is silent
-------------------------------------------

- Read latency of the pattern memory counts from the accepting edge to the
  edge that samples ACK, as the specification's Timing section defines it.
- The timeout counts clocks with CYC high and neither ACK nor ERR; the
  pulse is expected in the clock after the count reaches FETCH_TIMEOUT. A
  clock that samples ERR is not counted, so ERR in the clock where the count
  would reach FETCH_TIMEOUT is an ERR abort (cause 1) and no timeout; a clock
  with CYC low starts the count again.
- The timeout abort drops CYC in the clock after the count reaches
  FETCH_TIMEOUT, as an ERR abort does in the clock after ERR.
- After a pin reset STATUS reads 0 (SER_BUSY included: the specification
  drives WRSTN low only while in reset).
- "CYC dropped the clock after" ERR is read as CYC low in the clock after
  the edge that samples ERR; after ``seq_fetch_stop`` CYC is low from the
  stop edge.
- The diagnosis port is checked two edges after DIAG_INDEX changes; the
  register bench models the checker with one registered read.
- ``irq_o`` is taken as combinational over its register flops: it rises at
  the end edge.
- STALL_CYCLES in an abort during a stall counts the clocks from the issue
  edge of the missing record's slot to the clock before the abort edge.
- The clock after a run's end edge stalls the control slave even with no
  request waiting (the specification states it without condition).
- SOFT_RESET while a run is busy: the soft reset pulse to the serial unit
  may come in the clock after the end edge or one clock later; it may not
  come while ``seq_run_busy_i`` is high. While idle it comes in the clock
  after the accept, with the abort pulse (the internal interface table).
- SER_BUSY after SOFT_RESET: 1 for accepts from the clock after the accept
  edge up to edge P + WRSTN_CLOCKS, P the edge ending the soft reset pulse
  (the last clock WRSTN is low, the serial unit driving WRSTN low for the
  WRSTN_CLOCKS clocks after the pulse); at edge P + WRSTN_CLOCKS + 1 either
  value passes, from the next edge on 0 (unless a command runs). A SER_CMD
  or START accepted at any of the window's clocks must be refused.
- The register bench's checker model returns 0 or random data while a run
  is busy (the pipeline owns the context RAM's read port) and writes the
  run's last context at the end edge.
- The benches start with ``rst_n`` high and drop it at time 1, so the
  asynchronous reset takes effect before the first clock edge even from
  Verilator's random initial state.
- After a software abort that wins over a stop, the pattern bus is checked
  as after the stop, counted from the abort edge Ax: CYC low from the clock
  ending at Ax + 2, no request accepted after Ax + 1 (the specification's
  stop paragraph says the fetch stops as for a software abort).
- FAIL_ADDR after a stop whose ERR or timeout came at S, too late to abort,
  is the failing request's address: the error bit is set, and the Registers
  section defines FAIL_ADDR as the address of the request that got ERR or
  timed out.
- An ERR sampled at S + 1, the last clock in which CYC may be high, comes
  after the stop and is ignored like a later ACK (specification, Timing):
  no error bit, FAIL_ADDR 0, the run ends stopped. Where CYC is already low
  in that clock the ERR cannot be sampled; the bench prints a note and
  expects the same outcome.
- A timeout whose count reaches FETCH_TIMEOUT in the clock ending at S + 1
  is taken as the ERR sampled at S + 1: after the stop, ignored, no error
  bit, FAIL_ADDR 0 (the specification names the timeout only in the clock
  ending at S and the ERR at S + 1). One set to expire later cannot, as
  CYC is low from the clock ending at S + 2 and the count needs CYC high;
  where CYC is already low at S + 1 the bench prints a note as for the
  ERR.
- A SOFT_RESET whose abort is taken after S is ignored like an ABORT there:
  the run ends stopped and keeps a stopped run's registers (a soft reset
  keeps register values). Its WRSTN follows the end edge: the pulse to the
  serial unit in one of the two clocks after the end edge (as decided above
  for a busy run), WRSTN low in the WRSTN_CLOCKS clocks after the pulse.
- A held record: the bench clears the memory's hang at the negative edge
  before edge X, so the memory raises ACK at X and the engine samples it at
  X + 1. Expected issue edges come from the ACK edges the pattern bus shows:
  a record is usable from the edge after the one that sampled its ACK (as
  the Timing section puts it for record 0), and a record never answered
  holds the issue stage for good.
- A stop taken in a stalled clock: the clock ending at S, where the stop is
  taken, is not a lost slot (as for an abort during a stall), so a stall
  that starts at S adds nothing to STALL_CYCLES.
- The fetch faults at S - 1 and S are placed from a probe run with the same
  fixed read latency and no fault: the pattern bus's timing before S does
  not depend on the compares, so a record's response edge in the probe is
  its edge in the faulty run, and the hung-record run with the timeout off
  gives the count of clocks without a response at S - 1 and S. The faulty
  run checks that the ERR or the count's limit falls on the intended edge;
  a misplaced fault fails as bench timing.
- STALL_CYCLES of a run stopped during a slow fetch counts the lost slots
  at issue edges before S (as for an abort during a stall): S - I0 minus
  the slots issued.
- The checker has no TAM_LATENCY parameter (its slots arrive already
  aligned), so the unit bench expresses the tightest read-modify-write as
  revisits N_TILES clocks apart with no stall; the longest pipeline at the
  shortest revisit (N_TILES = 4, TAM_LATENCY = 3) runs in ``engine_seq_n4_tl3``
  with the engine's bound pending-write assertion.
- At N_TILES = 64 the engine bench reads the contexts of the failing tiles
  and of every seventh tile after a failing run, to keep the run short. For
  the same reason its lost slot between If and S falls at If + 1 and
  If + 1 + TL only, its SOFT_RESET is taken at S, S + 1 and Es only, and its
  pin reset falls in the drain's first and last clocks only.

Not covered by the engine unit tests
------------------------------------

- Fail-count saturation through the whole engine (checker unit only, at
  N_TILES = 4).
