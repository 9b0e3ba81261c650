Wrapper unit tests
==================

Testbench ``tb_wrapper`` (``tb/unit/tb_wrapper.sv``) drives one
``herd_tam_wrapper`` around a behavioural core (``tb_wrapper_core``) with
``TAM_W`` scan chains of unequal lengths, a functional next-state and output
function and a noise input that makes the core outputs random traffic.

A reference model of this specification runs in lockstep: the WIR shift
stage, opcode register and the four functional select flops (tile-output
pair, core-input pair) moved one step a clock toward the opcode register's
instruction by the specification's step rule, with the mode ``transit`` while
a pair is short of its target; WBY, the WBR shift and update stages placed by
the specification's rule, the parallel bypass register (0 after ``rst_n``,
kept through WRSTN and other instructions), and the strobe table
of the instruction in force (WBR ports merged in EXTEST, nothing moving in an
intermediate clock, WPC strobes acting under WRSTN with the update stages
going safe). The expected tile outputs and core inputs are computed from the
select flops, the core enables, WPO and WSO from the mode. Inputs change 1 ns
after the rising edge; at every falling edge the model computes every wrapper
output from its state and the present inputs and compares all of them (tile
outputs, core inputs, core clock enable, scan enable, core scan-in, WPO, WSO),
then steps with the pre-edge values. Values the specification leaves open
(WBR contents and WBY after reset) carry a known bit and are not compared
until written. The directed phases add explicit checks from closed forms of
the placement rule and of the select-change table. Random traffic comes from
an xorshift generator seeded by ``+seed``. Each run prints ``COVER:`` counts
and fails if a cover point below was never hit; a watchdog fails it after
200,000 clocks. A phase that loads an instruction and goes on waits out the
intermediate clock of a two-edge change; the pair phases drive that clock
themselves.

.. list-table:: Phases (every test runs all of them, in this order)
   :header-rows: 1
   :widths: 22 78

   * - phase
     - what it checks
   * - reset
     - starts from reset (random initial state in Verilator); NORMAL from the
       assertion on, outputs checked during reset and release
   * - wir_opcodes
     - serial load of every opcode 0x0 to 0xF, CaptureWR readback twice (the
       capture reads the update stage, not the shifted bits); undefined
       opcodes read back as written
   * - traffic_op_N
     - for each opcode, 300 clocks of random functional traffic, random WPC
       strobes and WSC data-register and WIR shift/capture strobes: the
       instruction table every clock, NORMAL and BYPASS transparency,
       safe values in INTEST, EXTEST and ISOLATE, excluded bits passing
       through, undefined opcodes acting as BYPASS
   * - extest_serial
     - EXTEST over WSI/WSO: tile outputs unchanged while shifting, UpdateWR
       puts serial position ``f(cell)`` on each tile output, CaptureWR loads
       the tile inputs into the input cells, the unload order is segment 0
       head first to segment ``TAM_W-1`` tail last
   * - extest_parallel
     - three loads over WPI with idle clocks between beats: WPC update drives
       the tile outputs from segment ``c mod TAM_W`` position
       ``c div TAM_W``, WPC capture takes the tile inputs, the unload shows
       position ``len_s-1-b`` in beat ``b`` and the new stimulus after
   * - intest_parallel
     - four overlapped loads and unloads with the core chains inside the
       segments: after a load the input cells drive the core and core chain
       ``s`` holds its stimulus positions; WPC capture gives the core exactly
       one functional clock with scan enable low, output cells take the core
       outputs, input cells hold; the core holds between strobes; WPO is the
       tail before the shift
   * - bypass_F, _9, _5
     - parallel bypass register: WPO is the WPI of the last WPC shift (one
       shift of delay), capture and update strobes change nothing
   * - mode_change
     - NORMAL stays transparent while EXTEST is shifted into the WIR under
       traffic and switches at the UpdateWR edge exactly; then every pair of
       the five instructions with random traffic between the WIR shifts
   * - wrstn_*, rst_*
     - WRSTN in a serial DR shift, a serial WIR shift, between parallel EXTEST
       strobes, with a WPC update (the reset wins) and with a parallel INTEST
       shift strobe; ``rst_n`` asserted with a ShiftWR or WPC shift strobe
       high. After each: NORMAL at once, WIR shift and update stages NORMAL,
       update stages at their safe values when EXTEST is loaded again
   * - wsc_multi_strobe
     - 1,500 clocks of random WSC vectors (any mix of strobes, WRSTN low one
       clock in twelve): the specification's first-match priority for the WIR
       and the data registers
   * - wpc_ignored_*
     - WPC strobes in NORMAL and ISOLATE: WPO stays 0, and the WBR shift and
       update stages read back unchanged in EXTEST
   * - long_random
     - 6,000 clocks mixing everything above, including UpdateWR of random
       opcodes, WRSTN with WPC strobes and ``rst_n`` pulses
   * - pair_A_B_vN
     - every ordered pair of NORMAL, INTEST, EXTEST, ISOLATE, BYPASS (0xF) and
       the undefined opcode 0x9, same to same included, in six variants, with
       random tile inputs and core outputs every clock. Before each change the
       input cells and update stages are loaded over WPI with the complement
       of their safe values and WBY takes a new bit, so every source a mux
       passes differs from the safe value. v0: random WPC and data-register
       WSC strobes in the clock after the UpdateWR edge (ignored in an
       intermediate clock, acting under B after a one-edge change); closed-form
       checks from the select-change table: in the intermediate clock every
       cell-backed output safe, core clock and scan enable 0, WPO 0; B's
       sources exactly at the second edge, or at the UpdateWR edge for a
       one-edge change. v1: a second UpdateWR of the same opcode in the
       intermediate clock (the change still ends at the second edge). v2:
       WRSTN low in the intermediate clock with random other WSC and WPC
       strobes, NORMAL two edges later. v3: CaptureWR in the UpdateWR clock
       (wins, no update, reads A), CaptureWR in the intermediate clock (reads
       B), CaptureWR after the change (B). v4: the WIR shifts in the
       intermediate clock (ShiftWR with UpdateWR: the shift wins) and the next
       change follows at once. v5: ``rst_n`` asserted in the intermediate
       clock, NORMAL at once
   * - pair_rand_A_B
     - three random undefined opcodes (0x4 to 0xE) to and from each of the
       five instructions, each in a random variant
   * - strobes_M, strobes_wrstn_M
     - for each instruction M, all 64 combinations of the three WPC strobes
       with the three data-register WSC strobes (``select_wir`` low) in one
       clock, in a random order, each followed by a parallel unload of the
       registers the instruction opens (EXTEST: the WBR segments; INTEST: the
       segments with the core chains; otherwise one clock, WSO showing WBY),
       so the lockstep model sees every cell; then the eight WPC vectors with
       WRSTN low and random WSC bits, each followed by a reload of M and the
       unload (update stages safe, shift stages as the WPC strobe left them)
   * - strobe_random
     - 1,200 clocks of random WSC vectors (``select_wir`` included, WRSTN low
       one clock in ten) with random WPC vectors: random opcodes and mode
       changes, every strobe combination also in intermediate clocks
   * - bypass_hold_*
     - the specification's bypass register table, tracked by the phase
       itself and checked against WPO after every edge (the register in
       BYPASS, 0 in NORMAL, ISOLATE and an intermediate clock), beside the
       lockstep check: ``rst_n`` in operation (in BYPASS and in INTEST, WPC
       strobes at its assertion) gives 0 in BYPASS before the first shift;
       WRSTN low one clock and two, with and without a WPC shift in its
       clocks (acting in the first, under BYPASS, and not in the second),
       keeps the register, and BYPASS shows it again; BYPASS to NORMAL,
       INTEST, EXTEST, ISOLATE, 0xF and a random undefined opcode and back,
       with random strobes there, a WPC shift in each UpdateWR clock (acting
       only where BYPASS is the old instruction), WRSTN in the other
       instruction and an INTEST to EXTEST change on the way. Every value
       written differs from 0 and from the one before

.. list-table:: Tests (``tests/unit_wrapper.tests``, Verilator with the bound
   checkers, and Icarus)
   :header-rows: 1
   :widths: 24 56 20

   * - test
     - configuration
     - seed
   * - wrapper_default
     - defaults: ``TAM_W`` 8, 8 + 8 cells, chains 3,6,2,5,4,1,7,3
     - 1
   * - wrapper_default_seed7
     - defaults
     - 7
   * - wrapper_odd
     - ``TAM_W`` 3, ``IN_W`` 7 (bits 2, 5 excluded), ``OUT_W`` 5 (bits 1, 3
       excluded), 5 + 3 cells in segments of 3, 3, 2, ``IN_SAFE`` 0x53,
       ``OUT_SAFE`` 0x16, chains 3,5,4
     - 2
   * - wrapper_example
     - the specification's worked example: ``TAM_W`` 4, 2 + 3 cells
       (segments without input or output cells), chains 2,3,3,2; the
       placement is also compared with the example's table
     - 3
   * - wrapper_tam1
     - ``TAM_W`` 1, ``IN_W`` 3 (bit 1 excluded), ``OUT_W`` 2, chain of 7
     - 4

Each run is about 23,000 clocks: under a second in Verilator, one to three
minutes in Icarus (the manifest allows 900 s).

Cover points (each must be hit, else the test fails): every WPC strobe
(shift, capture, update) in each of the five instructions; every opcode
0x0 to 0xF loaded by UpdateWR; every change between two of the five
instructions, same to same included; a clock with two or more WSC strobes;
WRSTN with another WSC strobe; WRSTN and ``rst_n`` in a serial and in a
parallel shift; an ignored WPC strobe; a checked INTEST capture, EXTEST serial
unload, EXTEST parallel unload and bypass run; the bypass register kept
through WRSTN low one clock and two, a WPC shift in a WRSTN clock, the
register cleared by ``rst_n`` in operation, and the register kept through
each of the five instructions; every ordered pair of the six
opcodes of the pair phase in each of the six variants; a change to or from a
random undefined opcode; in each of the five instructions every one of the 64
WPC and data-register WSC vectors with WRSTN high and every one of the 8 WPC
vectors with WRSTN low (counted from the driven strobes and the model's
instruction); in an intermediate clock: a WPC or data-register strobe, a
second UpdateWR, WRSTN, CaptureWR of the WIR and ``rst_n``. The run prints the
intermediate-clock counts on a second ``COVER:`` line.

Decisions where the specification is silent: WBY's value after reset is not
compared until WBY is written; the core scan-in outside INTEST is not
compared.

Not covered: a second UpdateWR with another opcode in an intermediate clock,
which the ports cannot produce (the shift stage cannot change in that one
clock, as the specification says); v4 is the nearest sequence, and it starts
the next change from a settled instruction. The skew between two select flops
is not visible in a zero-delay simulation: this testbench checks the source of
every mux in every clock; that at most one select flop of a mux changes per
edge is checked on the flops by the bound checker in Verilator runs, not
here.
