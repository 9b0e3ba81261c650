=====================================================
herd_tam_tap: IEEE 1149.1 TAP to the package pins
=====================================================

``herd_tam_tap`` is a companion top of herd-tam: an IEEE 1149.1 test access
port that brings the wrappers' serial port (WSC, WSI, WSO) to the package
pins, gives the chip's pad boundary-scan register its TAP-side controls, and
lets a tester program and run the engine from the pins through a Wishbone
bridge, with no processor. It follows "IEEE Standard Test Access Port and
Boundary-Scan Architecture" (IEEE Std 1149.1), sections "Test access port",
"TAP controller", "Instruction register" and "Test data registers". Opcodes
are this project's own. The block is usable alone and changes neither the
engine nor the wrapper.

.. contents::
   :local:
   :depth: 1

System view
===========

::

    package pins                        herd_tam_tap
    TCK TMS TDI TRST_N --> [sync x4] -> controller (16 states) -> IR, decode
    TDO, TDO enable   <-- TDO flop <--- BYPASS | IDCODE | CTL_ACCESS | IR
                                          |  ^                  |
          pad boundary-scan register <----+  |  bsr_* port      | ctl_* master
          (outside the block)  bsr_so_i -----+                  |  Wishbone B4
                                                                 v  pipelined
     wsc_o, wsi_o ---> herd_tam_engine ext_wsc_i, ext_wsi_i   ctl_* slave of
     wso_i <---------- herd_tam_engine ext_wso_o              herd_tam_engine
                       (or straight to a wrapper chain:
                        wsc_o to every wrapper, wsi_o to wrapper 0,
                        wso_i from the last wrapper)

At chip level the tester first writes the engine's WSC_SEL.EXTERNAL through
CTL_ACCESS; from then on the engine passes ``wsc_o`` and ``wsi_o`` to the
wrappers and returns the last wrapper's WSO on ``ext_wso_o``, all without a
flop, so the chain's timing is the same as with a direct connection. The
engine ANDs its own WRSTN into the TAP's, so a pin or soft reset of the engine
still reaches every wrapper.

Parameters
==========

.. list-table::
   :header-rows: 1
   :widths: 18 22 14 46

   * - parameter
     - default
     - legal
     - meaning
   * - ``IR_W``
     - 4
     - 3 to 8
     - instruction register length
   * - ``IDCODE_VALUE``
     - ``32'h1485_4001``
     - bit 0 = 1
     - IDCODE register contents: [31:28] version 1, [27:12] part number
       0x4854, [11:1] manufacturer identity (0 here: the integrator sets the
       JEDEC code), [0] 1

Elaboration stops on an ``IR_W`` outside its range or an ``IDCODE_VALUE``
with bit 0 clear. Fixed constants (``herd_tam_tap_pkg``): ``CTL_DR_W`` = 46
(CTL_ACCESS register length) and ``CTL_TIMEOUT_CLOCKS`` = 256 (the bridge's
no-response limit). The TCK limit, ``TCK_MIN_PHASE`` = 2 clk periods per TCK
phase, is a figure of this specification (Clocking) that no logic counts.

Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 22 7 10 61

   * - port
     - dir
     - width
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - the chip's 50 MHz clock; asynchronous active-low reset (through
       ``herd_tam_rst_sync``)
   * - ``tck_i``, ``tms_i``, ``tdi_i``
     - in
     - 1
     - TCK, TMS, TDI pins, asynchronous to ``clk``
   * - ``trst_n_i``
     - in
     - 1
     - TRST_N pin, active low, asynchronous to ``clk`` (tie high if the
       package has no TRST_N)
   * - ``tdo_o``
     - out
     - 1
     - TDO, from a flop; 0 while ``tdo_oe_o`` is 0
   * - ``tdo_oe_o``
     - out
     - 1
     - TDO pad output enable, from a flop; 1 from the falling step in
       Shift-IR or Shift-DR to the falling step in the Exit1 state after it
       (see TDO below)
   * - ``wsc_o``
     - out
     - ``wsc_t``
     - WSC to the engine's ``ext_wsc_i`` or to every wrapper; every field a
       flop
   * - ``wsi_o``
     - out
     - 1
     - WSI to the engine's ``ext_wsi_i`` or to wrapper 0; a flop
   * - ``wso_i``
     - in
     - 1
     - WSO from the engine's ``ext_wso_o`` or from the last wrapper
   * - ``bsr_select_o``
     - out
     - 1
     - the pad boundary-scan register is the selected data register
       (SAMPLE/PRELOAD or EXTEST); a flop
   * - ``bsr_extest_o``
     - out
     - 1
     - EXTEST is the current instruction: the pads take the register's update
       stage; a flop
   * - ``bsr_capture_o``, ``bsr_shift_o``, ``bsr_update_o``
     - out
     - 1
     - one-clock enables of the pad register, flops (see Clocking)
   * - ``bsr_si_o``
     - out
     - 1
     - serial input of the pad register (TDI as sampled); a flop
   * - ``bsr_so_i``
     - in
     - 1
     - serial output of the pad register (its tail, a flop output)
   * - ``ctl_cyc_o``, ``ctl_stb_o``, ``ctl_we_o``
     - out
     - 1
     - Wishbone B4 pipelined master: cycle, strobe, write
   * - ``ctl_adr_o``
     - out
     - 8
     - byte address (the engine's control address width)
   * - ``ctl_dat_o``, ``ctl_sel_o``
     - out
     - 32, 4
     - write data, byte enables
   * - ``ctl_dat_i``
     - in
     - 32
     - read data, taken with ACK
   * - ``ctl_ack_i``, ``ctl_err_i``, ``ctl_stall_i``
     - in
     - 1
     - Wishbone responses and stall

The ``ctl_*`` names match the engine's control slave port by port, so
``ctl_cyc_o`` connects to ``ctl_cyc_i`` and so on. Every output is a flop
output; no input reaches an output through logic alone.

Clocking and the TCK limit
==========================

There is one clock domain, ``clk``. TCK is not a clock: ``tck_i``,
``tms_i``, ``tdi_i`` and ``trst_n_i`` pass one ``herd_tam_sync`` (two flops
per bit, all four bits sampled at the same edges), and a third flop
(``tck_prev``) holds the synchronised TCK of the clock before. A rising
strobe is ``tck_sync & ~tck_prev``; a falling strobe ``~tck_sync &
tck_prev``; both are decoded from flops and last one clock.

Edges, for one TCK pin edge:

- **S**: the first ``clk`` edge whose first-stage sample shows the new TCK
  level. S lies within one clk period after the pin edge (a first stage that
  goes metastable at the edge before resolves by S at the latest).
- **R** = S + 2 for a rising TCK edge, **F** = S + 2 for a falling one: the
  step edge, at which the strobe (high in the clock before) acts.

So the controller steps 2 to 3 clk periods after the TCK pin edge. TMS and TDI
are the values the synchroniser took at S, the same edge that first saw TCK
high.

.. list-table:: What happens at which clk edge
   :header-rows: 1
   :widths: 30 70

   * - edge
     - action
   * - R (rising strobe)
     - controller state steps with TMS; IR and the TAP's own data registers
       (BYPASS, IDCODE, CTL_ACCESS) capture or shift; the pulse flops of
       ``bsr_capture_o``, ``bsr_shift_o``, ``capture_wr``, ``shift_wr`` load
       1 for a Capture-DR or Shift-DR step; for a Shift-DR step ``wsi_o``
       loads TDI under WIR_SCAN and WDR_SCAN, ``bsr_si_o`` under
       SAMPLE/PRELOAD and EXTEST; otherwise each holds
   * - R + 1
     - the pulse is over; a receiver (wrapper, pad register) has acted at
       this edge: it samples the pulse and WSI / serial in at R + 1
   * - F (falling strobe)
     - Update-IR: the IR update stage and its decode flops load; Update-DR:
       the pulse flops of ``bsr_update_o`` and ``update_wr`` load 1, and
       CTL_ACCESS issues its request; ``tdo_o`` and ``tdo_oe_o`` load (next
       section)
   * - F + 1
     - the update pulse is over; its receiver has updated at this edge

Capture and shift act on the state the controller leaves at R (Capture-xR,
Shift-xR), update on the state it is in at F (Update-xR), as in IEEE 1149.1.
An enable leaving the block is a flop loaded at R or F, high for exactly the
one clock after it.

TDO. At F the TDO flop loads, while the controller is in Shift-IR or Shift-DR,
bit 0 of the selected register, or ``wso_i`` / ``bsr_so_i`` for an external
chain, and ``tdo_oe_o`` loads 1; in any other state both load 0. An external
chain shifts at R + 1 and its tail, a flop output, settles in the clock
(R + 1, R + 2]. The limit below makes F >= R + 2, so the bit sampled at F is
the one the last shift brought to the tail, as IEEE 1149.1 requires.

The limit (``TCK_MIN_PHASE``): each TCK phase, high and low, lasts at least 2
clk periods (plus the first synchroniser stage's setup and hold window and
the board's TCK jitter), so TCK is at most clk / 4: 12.5 MHz at the 50 MHz
clock. Each phase then spans at least two clean sampling edges, and
F >= R + 2, R(next) >= F + 2.

Pin timing at the limit, with T the clk period:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - figure
     - value
   * - TCK pin edge to controller step (R or F)
     - more than 2 T, at most 3 T
   * - TMS, TDI stable around a rising TCK edge
     - from the edge to at least 1 T after it (a tester that changes them at
       the falling edge has 2 T of margin at clk / 4)
   * - TRST_N low to Test-Logic-Reset
     - at most 3 T; TRST_N low for at least 2 T
   * - falling TCK edge to a new TDO
     - at most 3 T plus clock-to-output and pad delay
   * - TDO held
     - until at least 2 T after the next falling TCK edge

TDO therefore is not valid at the rising edge that follows a low phase of
2 T: at clk / 4 a tester strobes TDO at the next falling TCK edge (valid
from 3 T after a falling edge until 2 T after the next one). A receiver that
samples TDO at the rising edge, as the next device of a board chain does,
needs a low phase of at least 4 T (TCK at most clk / 6 with 2 T high and 4 T
low).

::

    clk edge    0   1   2   3   4   5   6   7   8   9   10  11  12  13
    TCK pin     __/-------\_______/-------\_______/-------\_______/----
    first stage ____/-------\_______/-------\_______/-------\_______/--
    tck_sync    ________/-------\_______/-------\_______/-------\______
    tck_prev    ____________/-------\_______/-------\_______/-------\__
    edge S          S       S       S       S       S       S       S
    step                    R       F       R       F       R       F
    rise strobe ________/---\___________/---\___________/---\__________
    fall strobe ________________/---\___________/---\___________/---\__

TCK at clk / 4: pin edges between clk edges 0 and 1, 2 and 3, ...; S at 1,
3, 5, ...; R at 3, 7, 11; F at 5, 9, 13.

Beyond the limit:

- A phase shorter than 2 T but longer than about 1 T: every edge is seen and
  the controller and the TAP's own registers work, but F can be R + 1, so
  the TDO flop may sample ``wso_i`` or ``bsr_so_i`` before the external
  chain's shift reaches its tail: TDO repeats the previous bit of a wrapper
  or pad-register scan. The enables stay one clock long.
- A phase of 1 T or less may be missed altogether: the controller skips or
  merges TCK cycles and leaves step with the tester. Every state stays a
  legal one, nothing hangs (the bridge ends any transfer within its limit),
  and TRST_N or five TCK cycles with TMS high at a legal rate bring the
  controller back to Test-Logic-Reset.

The controller
==============

Sixteen named states (``tap_state_e``), IEEE 1149.1's state graph. The
controller steps only at a rising strobe, and is forced to Test-Logic-Reset at
every clk edge while the reset condition holds (Reset behaviour).

.. list-table::
   :header-rows: 1
   :widths: 24 8 22 22 24

   * - state
     - code
     - next, TMS = 0
     - next, TMS = 1
     - at the step that leaves it (R) / in it (F)
   * - Test-Logic-Reset
     - 0xF
     - Run-Test/Idle
     - Test-Logic-Reset
     - IR update stage holds IDCODE; WRSTN low
   * - Run-Test/Idle
     - 0xC
     - Run-Test/Idle
     - Select-DR-Scan
     -
   * - Select-DR-Scan
     - 0x7
     - Capture-DR
     - Select-IR-Scan
     -
   * - Capture-DR
     - 0x6
     - Shift-DR
     - Exit1-DR
     - R: selected data register captures
   * - Shift-DR
     - 0x2
     - Shift-DR
     - Exit1-DR
     - R: selected data register shifts; TDO enabled from F
   * - Exit1-DR
     - 0x1
     - Pause-DR
     - Update-DR
     -
   * - Pause-DR
     - 0x3
     - Pause-DR
     - Exit2-DR
     -
   * - Exit2-DR
     - 0x0
     - Shift-DR
     - Update-DR
     -
   * - Update-DR
     - 0x5
     - Run-Test/Idle
     - Select-DR-Scan
     - F: selected data register updates
   * - Select-IR-Scan
     - 0x4
     - Capture-IR
     - Test-Logic-Reset
     -
   * - Capture-IR
     - 0xE
     - Shift-IR
     - Exit1-IR
     - R: IR shift stage loads the capture value
   * - Shift-IR
     - 0xA
     - Shift-IR
     - Exit1-IR
     - R: IR shift stage shifts; TDO enabled from F
   * - Exit1-IR
     - 0x9
     - Pause-IR
     - Update-IR
     -
   * - Pause-IR
     - 0xB
     - Pause-IR
     - Exit2-IR
     -
   * - Exit2-IR
     - 0x8
     - Shift-IR
     - Update-IR
     -
   * - Update-IR
     - 0xD
     - Run-Test/Idle
     - Select-DR-Scan
     - F: IR update stage and decode load

Five rising TCK edges with TMS high reach Test-Logic-Reset from any state.
All sixteen 4-bit codes are states, so the state register has no illegal
value.

Instruction register
====================

``IR_W`` bits. The shift stage captures ``IR_CAPTURE`` = binary 0...01 (bit 0
is 1, bit 1 is 0, the others 0) at Capture-IR; in Shift-IR it shifts right:
TDI enters bit ``IR_W - 1`` and bit 0 goes to TDO, so an opcode is shifted in
least significant bit first. At the falling strobe in Update-IR the update
stage takes the shift stage, and the decoded selects (``tap_sel_t``, one flop
each) load at the same edge, so every select and mode output changes once,
at that edge, and never while the IR shifts. In Test-Logic-Reset the update
stage and selects load IDCODE at every clk edge; ``rst_n`` resets them to
IDCODE.

.. list-table:: Opcodes (``IR_W`` bits, zero-extended; BYPASS all ones)
   :header-rows: 1
   :widths: 18 12 20 50

   * - instruction
     - opcode
     - data register
     - effect
   * - EXTEST
     - 0x00
     - pad register (``bsr_so_i``)
     - ``bsr_select_o`` and ``bsr_extest_o`` 1
   * - SAMPLE/PRELOAD
     - 0x01
     - pad register (``bsr_so_i``)
     - ``bsr_select_o`` 1, ``bsr_extest_o`` 0
   * - IDCODE (after reset)
     - 0x02
     - IDCODE, 32 bits
     -
   * - WIR_SCAN
     - 0x04
     - wrapper chain (``wso_i``)
     - ``wsc_o.select_wir`` 1; WSC strobes follow the DR steps
   * - WDR_SCAN
     - 0x05
     - wrapper chain (``wso_i``)
     - ``wsc_o.select_wir`` 0; WSC strobes follow the DR steps
   * - CTL_ACCESS
     - 0x06
     - CTL_ACCESS, 46 bits
     - Update-DR issues a Wishbone transfer
   * - BYPASS
     - all ones, and every other opcode
     - BYPASS, 1 bit
     -

Data registers
==============

.. list-table::
   :header-rows: 1
   :widths: 18 14 34 34

   * - register
     - length
     - captures (Capture-DR)
     - update (Update-DR)
   * - BYPASS
     - 1
     - 0
     - none
   * - IDCODE
     - 32
     - ``IDCODE_VALUE``
     - none
   * - CTL_ACCESS
     - 46
     - status and read data (below)
     - issues the request if REQ = 1
   * - pad register
     - the integrator's
     - ``bsr_capture_o`` pulse
     - ``bsr_update_o`` pulse
   * - wrapper chain, WIR_SCAN
     - ``4 * N`` (N wrappers)
     - CaptureWR: each WIR's current opcode
     - UpdateWR: each WIR loads
   * - wrapper chain, WDR_SCAN
     - the wrappers' selected data registers (N WBY flops in NORMAL)
     - CaptureWR
     - UpdateWR

Every register shifts right, TDI into its last bit and bit 0 out to TDO, so
bit 0 leaves first and the bit shifted in at shift j of a register-long scan
ends in bit j. The wrapper chain runs TDI -> ``wsi_o`` -> wrapper 0 -> ... ->
wrapper N-1 -> ``wso_i`` -> TDO: as in the engine's serial commands, the
bit shifted in at shift j of a WIR_SCAN ends in tile ``N - 1 - floor(j / 4)``,
bit ``j mod 4``.

WSC hand-over
=============

``wsc_o`` while the instruction is WIR_SCAN or WDR_SCAN:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - field
     - drive (all flops)
   * - ``select_wir``
     - 1 for WIR_SCAN, 0 for WDR_SCAN (and every other instruction); a decode
       flop of the IR, so it is constant from Update-IR to Update-IR
   * - ``capture_wr``
     - high for the one clock after R when R leaves Capture-DR
   * - ``shift_wr``
     - high for the one clock after every R that leaves Shift-DR (one pulse
       per shifting TCK edge); ``wsi_o`` loads TDI at that R and holds it
       until the next shifting R
   * - ``update_wr``
     - high for the one clock after F in Update-DR
   * - ``wrstn``
     - 0 exactly while the controller is in Test-Logic-Reset (loaded with the
       state, at the same edges), 1 otherwise, for every instruction

Under any other instruction ``capture_wr``, ``shift_wr`` and ``update_wr``
stay 0 and ``select_wir`` is 0. The wrappers therefore see, per data-register
scan, one CaptureWR clock, one ShiftWR clock per shifting TCK edge with WSI
stable in it, and one UpdateWR clock; the clocks between pulses are idle
(at least 3 at clk / 4). ``wso_i`` is sampled into the TDO flop at each F
in Shift-DR.

A scan of a two-bit wrapper chain at clk / 4 (Capture-DR, Shift-DR twice,
Exit1-DR, Update-DR, Run-Test/Idle), TMS 0, 0, 1, 1, 0 at the rising edges,
TDI 1 then 0, the chain capturing 1 (bit 0) and 0 (bit 1). ``select_wir`` is
1 throughout for WIR_SCAN and 0 for WDR_SCAN; WRSTN is 1::

    clk edge    0   1   2   3   4   5   6   7   8   9   10  11  12  13  14  15  16  17  18  19  20
    TCK pin     __/-------\_______/-------\_______/-------\_______/-------\_______/-------\_______/-
    tck_sync    ________/-------\_______/-------\_______/-------\_______/-------\_______/-------\___
    step                    R       F       R       F       R       F       R       F       R
    state       Capture-DR  Shift-DR                        Exit1-DR        Update-DR       Run-Test
    capture_wr  ____________/---\_______________________________________________________________________
    shift_wr    ____________________________/---\___________/---\_______________________________________
    update_wr   ____________________________________________________________________/---\_______________
    wsi         ____________________________/---------------\___________________________________________
    wso         ________________/---------------\_______________/---------------------------------------
    tdo_oe      ____________________/-------------------------------\___________________________________
    tdo         ____________________/---------------\___________________________________________________

The wrapper captures at edge 4, shifts at 8 and 12 (WSI 1, then 0) and
updates at 18; TDO shows the captured bit 0 (1) from edge 5 and bit 1 (0)
from edge 9, and is released at 13 (Exit1-DR).

A WIR load of every tile with one opcode from the pins, after a CTL_ACCESS
write of the engine's WSC_SEL.EXTERNAL: Shift-IR WIR_SCAN, Update-IR; then
a data-register scan of ``4 * N`` bits, the opcode least significant bit
first, repeated N times; Update-DR gives the UpdateWR clock and every
wrapper takes its opcode.

Pad boundary-scan register port
===============================

``bsr_select_o`` is 1 under SAMPLE/PRELOAD and EXTEST, ``bsr_extest_o`` under
EXTEST only; both are IR decode flops. While ``bsr_select_o`` is 1,
``bsr_capture_o``, ``bsr_shift_o`` and ``bsr_update_o`` pulse exactly as
``capture_wr``, ``shift_wr`` and ``update_wr`` do above, ``bsr_si_o`` carries
TDI exactly as ``wsi_o`` does, and ``bsr_so_i`` is sampled into the TDO flop
at each F in Shift-DR, with the same timing: the register shifts at R + 1
and its tail, a flop output, must settle within the clock after. Otherwise
the three enables are 0. The pad register's length and capture values are
the integrator's; it is reset by the integrator, not by this block.

Control access (CTL_ACCESS)
===========================

CTL_ACCESS is a 46-bit data register (``CTL_DR_W``). What is shifted in is a
request; what Capture-DR loads is the bridge's status and read data. Bit 0 is
the first bit in and the first bit out.

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - bits
     - request (shifted in, acted on at Update-DR)
     - captured (Capture-DR, shifted out)
   * - 0
     - REQ: 1 = issue a transfer
     - 0
   * - 1
     - WE: 1 = write, 0 = read
     - DONE: the last issued transfer has ended
   * - 2
     - SEL[0]
     - ACK: it ended with ACK
   * - 3
     - SEL[1]
     - ERR: it ended with ERR
   * - 4
     - SEL[2]
     - TIMEOUT: it ended with no response within the limit
   * - 5
     - SEL[3]
     - BUSY: a transfer is in progress
   * - 6
     - ADR[0]
     - REFUSED: sticky, a request was refused since the last capture
   * - 7
     - ADR[1]
     - SHORT: sticky, an Update-DR found REQ = 1 after fewer than 46
       shifting steps since the last capture, and issued nothing
   * - 13:8
     - ADR[7:2]
     - 0
   * - 45:14
     - WDATA[31:0]
     - RDATA[31:0]: read data of the last transfer (0 after a write, an
       ERR without ACK or a timeout)

Capture-DR of a status scan loads REQ's position with 0, so a scan that
captures and updates without shifting issues nothing. A request needs at
least 46 shifting steps between Capture-DR and Update-DR; more are normal on
a board chain, where the TAP sees every device's bits and keeps the last 46.
After fewer, the captured status bits would sit in the request fields, so
the bridge counts the steps since the last CTL_ACCESS Capture-DR
(saturating at 46) and issues
nothing from a short scan: a status read may shift only the bits it needs.

The bridge (edges as in Clocking; E is the ending edge):

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - event
     - action
   * - F in Update-DR, REQ = 1, fewer than 46 shifting steps since
       Capture-DR
     - short: SHORT loads 1; nothing else changes, busy or not
   * - F in Update-DR, REQ = 1, at least 46 steps, not busy
     - issue: ``ctl_cyc_o``, ``ctl_stb_o`` and BUSY load 1;
       ``ctl_adr_o``, ``ctl_dat_o``, ``ctl_sel_o``, ``ctl_we_o`` load ADR,
       WDATA, SEL, WE and hold until the next issue; DONE, ACK, ERR, TIMEOUT
       and RDATA load 0
   * - F in Update-DR, REQ = 1, at least 46 steps, busy
     - refused: REFUSED loads 1 and nothing else; the transfer in progress
       goes on. Busy is BUSY in the clock ending at F, so a request whose F
       is the end edge E is refused, and that transfer ends at E as below
   * - F in Update-DR, REQ = 0
     - nothing
   * - an edge after the issue with ``ctl_stall_i`` low, STB high
     - request accepted: ``ctl_stb_o`` loads 0 (CYC stays high)
   * - the first edge E after the issue with ``ctl_ack_i`` or ``ctl_err_i``
       high (E <= issue + ``CTL_TIMEOUT_CLOCKS``)
     - end: CYC, STB and BUSY load 0, DONE 1, ACK and ERR the sampled
       ``ctl_ack_i`` and ``ctl_err_i``; RDATA loads ``ctl_dat_i`` if ACK and
       a read
   * - edge issue + 256 with no ACK or ERR sampled
     - end with TIMEOUT: CYC, STB and BUSY load 0, DONE and TIMEOUT 1
   * - R leaving Capture-DR under CTL_ACCESS
     - the register loads the values of the status flops before this edge;
       REFUSED and SHORT load 0, the step count restarts at 0

An ACK or ERR at edge issue + 256 ends the transfer normally. ACK and ERR
high together (which Wishbone B4 forbids a slave) end it with both flags 1
and RDATA loaded as for an ACK. ACK and ERR are
taken at any edge while CYC is high, also in the clock that accepts the
request. The bridge issues single transfers only: STB never rises while a
request is outstanding, and CYC is high exactly from the issue to E.

::

    clk edge       F   F+1 F+2 F+3
    ctl_cyc_o    __/-------\______
    ctl_stb_o    __/---\__________      the engine's slave: accepted at F+1,
    ctl_ack_i    ______/---\______      ACK in the next clock, E = F+2
    BUSY         __/-------\______
    DONE         --\_______/------

With the engine's slave (accept at F + 1, ACK sampled at F + 2) the transfer
takes 2 clocks. The next Capture-DR comes at least two TCK cycles after
Update-DR (Update-DR, Select-DR-Scan, Capture-DR), 10 clocks at clk / 4, so
a scan that follows a request always reads its result. The bridge's read
data is the engine's ``ctl_dat_o`` at ACK, unchanged: a read through the
bridge returns what the host reads. Where the integrator arbitrates the
bridge with the host, the arbiter's wait adds to the response time, which
must stay under 256 clocks (5.12 us at 50 MHz).

Reset behaviour
===============

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - reset
     - effect
   * - ``rst_n`` low (asynchronous)
     - every flop to its reset value: controller in Test-Logic-Reset, IR
       IDCODE, WRSTN 0, TDO 0 and disabled, every enable 0, ``wsi_o`` and
       ``bsr_si_o`` 0, bridge idle with its status, request fields
       (``ctl_adr_o``, ``ctl_dat_o``, ``ctl_sel_o``, ``ctl_we_o``) and step
       count 0; synchroniser flops TCK 0, TMS 1, TDI 1, TRST_N 0
   * - reset condition: synchronised TRST_N low, or low in the clock before
     - controller forced to Test-Logic-Reset at every clk edge, TCK strobes
       ignored, TDO 0 and disabled, the enables 0; the IR loads IDCODE from
       the next edge on
   * - five TCK cycles with TMS high
     - Test-Logic-Reset by the state graph, with the same effects
   * - Test-Logic-Reset
     - WRSTN 0, IR IDCODE; the bridge is untouched: a transfer in progress
       ends by ACK, ERR or the limit and its status is kept

The reset condition lasts one clock longer than the synchronised TRST_N, and
TRST_N's synchroniser resets to 0, so after ``rst_n`` is released the first
three clk edges ignore TCK: a TCK pin that is high at reset release gives no
rising strobe. TRST_N and Test-Logic-Reset do not reset the bridge, so no pin
sequence can cut a Wishbone cycle short.

Bad inputs
==========

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - input
     - outcome
   * - TCK beyond the limit
     - see Clocking: a wrong TDO bit of an external chain, or lost TCK
       cycles; every state legal, no hang, recovery by TRST_N or five TCKs
       with TMS high
   * - TMS or TDI changing within 1 T after a rising TCK edge
     - either the old or the new value is taken; the step is legal
   * - undefined opcode
     - BYPASS (1-bit register, captures 0)
   * - CTL_ACCESS request while busy
     - refused, REFUSED set (sticky until the next CTL_ACCESS capture), the
       transfer in progress goes on
   * - CTL_ACCESS request scan shorter than 46 bits
     - nothing issued, SHORT set (sticky until the next CTL_ACCESS capture),
       a transfer in progress goes on
   * - five TCKs with TMS high from a CTL_ACCESS Shift-DR
     - the path passes Update-DR: after 46 or more steps the request in the
       register issues (REQ = 1), after fewer it sets SHORT; then
       Test-Logic-Reset
   * - no ACK or ERR from the slave
     - the transfer ends at issue + 256 with TIMEOUT; CYC drops
   * - ACK or ERR after the limit, or with CYC low
     - ignored; an ACK that the slave gives for a timed-out request during a
       later transfer is taken as that transfer's
   * - scan of the wrong length
     - IEEE 1149.1 behaviour: the register holds the last bits shifted in

Bound assertions
================

``sva/herd_tam_tap_sva.sv`` is bound into ``herd_tam_tap`` for Verilator
runs: the state changes only at a rising strobe or under the reset condition,
and to the state the graph gives; the reset condition gives Test-Logic-Reset
and a disabled TDO at the next edge, and a clock in Test-Logic-Reset gives
IDCODE; exactly one data register selected; rising and falling strobes never
together;
each enable (``capture_wr``, ``shift_wr``, ``update_wr``, ``bsr_*``) lasts
one clock and at most one of capture, shift and update is high; WSC strobes
only under WIR_SCAN or WDR_SCAN and ``select_wir`` only under WIR_SCAN; pad
enables only under SAMPLE/PRELOAD or EXTEST; ``tdo_oe_o`` high only in
Shift-xR or in the Exit1-xR state before its falling edge, and after every
falling strobe equal to the state being Shift-IR or Shift-DR; ``tdo_o`` 0
while ``tdo_oe_o`` is 0; ``wsc_o.wrstn`` 0 exactly in Test-Logic-Reset;
Wishbone master: STB only with CYC, no STB while an earlier request is
pending (accepted, not answered), CYC high while a request is pending or
presented and low otherwise, STB and the request held while stalled, no CYC
longer than the limit. The checker decodes the TCK steps and the reset
condition from the synchronised pins itself: TDO and its enable change only
after a falling step or under the reset condition; the instruction selects
only after the falling step in Update-IR or in Test-Logic-Reset; ``wsi_o``
and ``bsr_si_o`` only after a shifting step under their instructions, to the
synchronised TDI; CYC rises only after a falling step in Update-DR under
CTL_ACCESS with 46 steps counted since Capture-DR; the request fields change
only at an issue, with CYC rising.

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - module
     - role
   * - ``herd_tam_tap``
     - top: synchroniser, reset synchroniser, units, BYPASS and IDCODE
       registers, TDO flop, WSC and pad enable flops
   * - ``herd_tam_sync``
     - synchroniser wrapper: two flops per bit, width and reset value
       parameters
   * - ``herd_tam_tap_ctrl``
     - TCK edge detection, reset condition, the 16-state controller, capture,
       shift and update strobes
   * - ``herd_tam_tap_ir``
     - instruction register: shift stage, update stage, decoded selects
   * - ``herd_tam_tap_bridge``
     - CTL_ACCESS register and the Wishbone master with its limit
   * - ``herd_tam_tap_pkg``
     - states, opcodes, selects, CTL_ACCESS fields, constants
