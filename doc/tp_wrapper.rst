Wrapper unit tests
==================

Testbench ``tb_wrapper`` (``tb/unit/tb_wrapper.sv``) drives one
``herd_tam_wrapper`` around a behavioural core (``tb_wrapper_core``) with
``TAM_W`` scan chains of unequal lengths, a functional next-state and output
function and a noise input that makes the core outputs random traffic.

A reference model of this specification runs in lockstep: WIR shift and update
stages, WBY, the WBR shift and update stages placed by the specification's
rule, and the parallel bypass register. Inputs change 1 ns after the rising
edge; at every falling edge the model computes every wrapper output from its
state and the present inputs and compares all of them (tile outputs, core
inputs, core clock enable, scan enable, core scan-in, WPO, WSO), then steps
with the pre-edge values. Values the specification leaves open (WBR contents
after reset, WBY while the WBR is selected) carry a known bit and are not
compared until written. The directed phases add explicit checks from closed
forms of the placement rule. Random traffic comes from an xorshift generator
seeded by ``+seed``. Each run prints ``COVER:`` counts and fails if a cover
point below was never hit; a watchdog fails it after 200,000 clocks.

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

Cover points (each must be hit, else the test fails): every WPC strobe
(shift, capture, update) in each of the five instructions; every opcode
0x0 to 0xF loaded by UpdateWR; every change between two of the five
instructions, same to same included; a clock with two or more WSC strobes;
WRSTN with another WSC strobe; WRSTN and ``rst_n`` in a serial and in a
parallel shift; an ignored WPC strobe; a checked INTEST capture, EXTEST serial
unload, EXTEST parallel unload and bypass run.

Decisions where the specification is silent: a WPC update outside EXTEST
changes nothing (the cell table defines update in EXTEST only; checked when
EXTEST follows); with WRSTN low, a WPC update loses to the reset, and what a
WPC shift or capture in that clock does to the shift stages is not checked.
Not covered: several WPC strobes in one clock, and a WPC strobe together with
a WSC strobe on the WBR in EXTEST (no priority is specified; the engine never
drives them).
