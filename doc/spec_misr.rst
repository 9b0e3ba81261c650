==========================================================
herd_tam_misr: time-shared MISR response compactor
==========================================================

``herd_tam_misr`` is a companion top of herd-tam: a multiple-input signature
register (MISR) compactor for field self-test. It listens to the TAM's return
path, folds every tile's response into a signature of its own and, at the end
of a run, compares every signature with a golden value and finds the majority
signature of the tiles, so that a faulty tile shows up as the outlier even
when no golden value is stored. Like the engine's checker it is time-shared:
one read-modify-write a clock serves every tile from one signature RAM. It
drives nothing on the TAM, changes neither the engine, the wrapper nor the
pattern source, and is usable alone.

.. contents::
   :local:
   :depth: 1

System view
===========

::

                    Wishbone B4 pipelined
     host ====> ctl_* (MISR control slave)
                       |
     +-----------------+------ herd_tam_misr ------------------------------+
     | regs: ID, CONFIG, CTRL, STATUS, ERROR, IRQ, SEED, GOLDEN,           |
     |       SHIFT_COUNT, MODE, TILE_MASK, LANE_MASK, maps, vote, window   |
     | seq: idle / armed / drain / analyse, slot counter, analysis sweep   |
     | obs: shift-slot encoder -> MISR_LATENCY flops -> WPO mux -> sample  |
     | sig: signature RAM (N_TILES x SIG_W flops), seed valid vector,      |
     |      RMW merge (one MISR step a clock), window read port            |
     | vote: golden compare, two-pass majority vote, fail and outlier maps |
     +------------------------------^----------------------^---------------+
                                    | wpc_i[k] (taps)      | wpo_i[k] (taps)
     engine or herd_tam_prpg  ==== WPI, WPC[k] ====>  wrapper k  ==== WPO[k] ==> engine
                                                       tile k

The MISR has inputs only on the TAM side: it taps every tile's WPC strobes
where they enter the wrappers and every tile's WPO, and it works the same
whichever source drives the TAM (the engine, or ``herd_tam_prpg`` in front of
it). Typical use is field self-test: the PRPG drives an inward run and the
MISR compacts the responses, with no pattern memory and no expected data.

One clock, ``clk`` (50 MHz), as for the other tops. ``rst_n`` is active low;
``herd_tam_rst_sync`` asserts the block's reset asynchronously and releases it
through two flops. Every control flop is reset; the signature RAM is datapath
and is not.

Parameters
==========

.. list-table::
   :header-rows: 1
   :widths: 18 10 14 58

   * - parameter
     - default
     - legal
     - meaning
   * - ``N_TILES``
     - 16
     - 4 to 64
     - tiles on the TAM (the engine's value)
   * - ``TAM_W``
     - 8
     - 1 to 8
     - TAM lanes per tile: the MISR's inputs (the engine's value)
   * - ``SIG_W``
     - 32
     - 16, 24, 32
     - signature length; selects the polynomial (Signature)
   * - ``MISR_LATENCY``
     - 0
     - 0 to 3
     - clocks from a strobe at ``wpc_i`` to its response at ``wpo_i``
       (Observation)

Elaboration stops on any value outside its legal range. The signature RAM
holds ``N_TILES x SIG_W`` bits; every legal combination fits in flops under
the 4,096-bit limit of a RAM wrapper:

.. list-table:: Signature RAM size (bits)
   :header-rows: 1
   :stub-columns: 1
   :widths: 25 25 25 25

   * - ``N_TILES``
     - ``SIG_W`` = 16
     - 24
     - 32
   * - 4
     - 64
     - 96
     - 128
   * - 16
     - 256
     - 384
     - 512
   * - 64
     - 1,024
     - 1,536
     - 2,048

No other array of the block is larger than ``N_TILES`` bits.

Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 26 7 20 47

   * - port
     - dir
     - width
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock, asynchronous active-low reset
   * - ``ctl_cyc_i``, ``ctl_stb_i``, ``ctl_we_i``
     - in
     - 1
     - control slave, Wishbone B4 pipelined
   * - ``ctl_adr_i``
     - in
     - 8
     - byte address (bits 1:0 ignored)
   * - ``ctl_dat_i`` / ``ctl_dat_o``
     - in/out
     - 32
     - write / read data
   * - ``ctl_sel_i``
     - in
     - 4
     - byte enables for writes
   * - ``ctl_ack_o``, ``ctl_err_o``, ``ctl_stall_o``
     - out
     - 1
     - termination, stall (Signature window)
   * - ``wpc_i``
     - in
     - ``wpc_t [N_TILES-1:0]``
     - the strobes as delivered to wrapper k's ``wpc_i``
   * - ``wpo_i``
     - in
     - ``[N_TILES-1:0][TAM_W-1:0]``
     - wrapper k's ``wpo_o``, directly or through ``MISR_LATENCY`` flops
   * - ``irq_o``
     - out
     - 1
     - level interrupt

``wpc_t`` is the package's three strobes (shift, capture, update). Every
output is a flop output, except ``irq_o`` (an AND-OR of flops).

Observation
===========

Shift slots
-----------

In a clock, tile k has a *shift slot* when ``wpc_i[k].shift`` is 1 and
``wpc_i[k].capture`` is 0 (a capture wins in the wrapper, so a clock with
both is a capture). ``update`` is ignored. Capture and update slots do not
compact. The TAM's rule, which the engine and the PRPG both keep, is that at
most one tile is strobed in a clock and that a tile is served once in every
``N_TILES`` issuing clocks.

The response of a shift slot is the tile's WPO in the slot's clock: the tail
of each WBR segment before the shift (the engine's chapter, Beats, patterns
and records). A tile's WPO changes only at its own slots, which are
``N_TILES`` clocks apart.

Alignment
---------

``MISR_LATENCY`` is the number of clocks from a strobe at the MISR's
``wpc_i`` to its response at the MISR's ``wpo_i``. With ``wpc_i`` tapped at
the wrappers' WPC inputs, as intended, it is the number of flops the
integrator puts on the return path between the wrappers' ``wpo_o`` and the
MISR's ``wpo_i``; with ``wpc_i`` tapped F flops before the wrappers it is F
plus those. The value is exact for any split, since WPO holds between slots.

Let c be the clock in which the shift slot is on ``wpc_i``, and ``E_c`` the
edge ending it. The slot is *aligned* in clock ``c + MISR_LATENCY`` and its
*sample edge* is ``A = E_c + MISR_LATENCY``:

::

   clk          _/~\_/~\_/~\_/~\_/~\_/~\_/~\_/~\_
   wpc_i[k]      [shift]                               clock c, ends at E_c
   wpo_i[k]      <---- response of tile k, MISR_LATENCY clocks later ---->
   aligned              [c + MISR_LATENCY]             wpo_i[k] sampled at A
   RAM read                    [read reg A+1]
   RAM write                          [write A+2]

The encoder reduces the strobes of clock c to one observation (a shift slot
and its tile, or several shift slots, or none) and carries it through
``MISR_LATENCY`` flops; in the aligned clock it selects ``wpo_i[tile]``.

Compaction rule
---------------

An aligned shift slot of tile t is *compacted* (enters the signature) when,
in its aligned clock:

- the MISR is armed (STATUS.ARMED, Compaction), and no stop is taken at A;
- tile t is in the active map (TILE_MASK latched at ARM);
- no other tile, active or not, has a shift slot in clock c;
- the previous aligned clock did not hold a lone shift slot of tile t (active
  or not).

A clock that breaks one of the last two rules while the MISR is armed and no
stop is taken is a TAM rule break: ERROR.STROBE is set, and none of that
clock's slots is compacted. Neither case happens with the engine or the PRPG;
the rule keeps a broken TAM from creating a slot hazard (Signature store).

The data of a compacted slot is ``D = wpo_i[t] & LANE_MASK`` (latched at
ARM): a lane whose mask bit is 0 (a known-unknown lane) enters as 0.
Compacted slots are counted (SLOT_COUNT).

Signature
=========

Update
------

Each tile t has a signature ``S_t`` of W = ``SIG_W`` bits, S[0] to S[W-1].
The MISR is an internal-XOR (Galois) shift register with the data entering at
bits 0 to ``TAM_W - 1``. One compaction of data D (``TAM_W`` bits, lane s in
bit s):

::

     S'[0] = S[W-1] ^ D[0]
     S'[i] = S[i-1] ^ (P[i] & S[W-1]) ^ D[i]      for i = 1 .. W-1,  D[i] = 0 for i >= TAM_W

     in words:  S' = ((S << 1) mod 2^W)  ^  (S[W-1] ? P : 0)  ^  D

           D[0]        D[1]              D[TAM_W-1]
            v           v                   v
     +->(+)->[S0]->(+)->[S1]->(+)-> ... ->(+)->[ ... ]-> ... ->[S(W-1)]--+
     |              ^            ^ where P[i] = 1                      |
     +--------------+------------+-------------------------------------+

P is the feedback mask of the table below: the coefficients of x^0 to
x^(W-1) of the polynomial p(x) (P[0] = 1). As polynomials over GF(2), with S
read as S[0] + S[1] x + ... , one step is ``S' = x S + D mod p(x)``: after
compacting D_1 .. D_n from a seed S_0 the signature is
``x^n S_0 + x^(n-1) D_1 + ... + D_n mod p(x)``, the remainder of the tile's
response stream. Two streams that differ alias to one signature only when
their difference is a multiple of p(x); for a random difference the chance
is 2^-W.

The polynomials are those of "Efficient Shift Registers, LFSR Counters, and
Long Pseudo-Random Sequence Generators" (Xilinx application note, 1996), the
table of taps for maximum-length LFSR counters, taps k read as the exponents
of p(x) (the same polynomials as the PRPG's chapter). Each is primitive: its
order is ``2^W - 1``, checked against every prime factor of ``2^W - 1``.

.. list-table:: Polynomials
   :header-rows: 1
   :widths: 10 20 36 34

   * - ``SIG_W``
     - taps k (table)
     - p(x)
     - feedback mask P
   * - 16
     - 16, 15, 13, 4
     - x^16 + x^15 + x^13 + x^4 + 1
     - 0xA011 (bits 15, 13, 4, 0)
   * - 24
     - 24, 23, 22, 17
     - x^24 + x^23 + x^22 + x^17 + 1
     - 0xC2_0001 (bits 23, 22, 17, 0)
   * - 32
     - 32, 22, 2, 1
     - x^32 + x^22 + x^2 + x + 1
     - 0x0040_0007 (bits 22, 2, 1, 0)

Example, ``SIG_W`` = 16, ``TAM_W`` = 8, LANE_MASK = 0xFF, SEED = 0xACE1:

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - compaction
     - S before
     - D
     - S after
   * - 1
     - 0xACE1
     - 0x5A
     - 0xF989
   * - 2
     - 0xF989
     - 0x00
     - 0x5303
   * - 3
     - 0x5303
     - 0xFF
     - 0xA6F9
   * - 4
     - 0xA6F9
     - 0x81
     - 0xED62
   * - 5
     - 0xED62
     - 0x3C
     - 0x7AE9

The same WPO values at ``SIG_W`` = 32, LANE_MASK = 0x0F, SEED = 0x1 (so D is
0xA, 0x0, 0xF, 0x1, 0xC) give 0x8, 0x10, 0x2F, 0x5F, 0xB2. At ``SIG_W`` = 24,
SEED = 0x80_0000 and D = 0x01, 0x02 give 0xC2_0000, 0x46_0003.

Signature store
===============

All signatures live in one RAM of ``N_TILES`` entries of ``SIG_W`` bits, in
flops behind ``herd_tam_misr_ram`` (one write port, two synchronous read
ports, read-before-write on a shared address, no reset). Port A serves the
read-modify-write pipeline and the analyses, port B the signature window.

Seeding. ARM seeds every signature in one clock, not by a sweep: it clears a
valid vector of ``N_TILES`` flops and latches SEED. A tile whose valid bit is
0 reads as the latched seed on both ports; its first compaction writes the
entry and sets the bit. SEED 0 gives cleared signatures.

Pipeline (one compaction a clock):

::

   edge:   A                       A+1                         A+2
           sample                  read                        merge + write
   obs --> [s1: tile, D]  -------> [s2: tile, D]  -----------> RAM[tile] <= step(old, D)
                          port A   [RAM read reg, valid bit]   valid[tile] <= 1
                                   old = valid ? RAM : seed

- At A the sample stage registers the compacted slot (tile, D).
- In the clock after A port A reads the tile; the data and the tile's valid
  bit are registered at A+1.
- In the clock after A+1 the merge computes ``step(old, D)`` (Signature,
  Update) combinationally; the RAM entry and the valid bit are written at
  A+2.

No slot hazard. A tile's entry is read (registered) at A+1 and written at
A+2, so only a read registered at A+2 could miss the write: a compacted slot
of the same tile sampled at A+1, the very next aligned clock. The TAM serves
a tile once in every ``N_TILES`` issuing clocks, so the next compacted slot of
the tile is sampled no earlier than ``A + N_TILES`` and read at
``A + N_TILES + 1``, which is ``N_TILES - 1 >= 3`` edges after the write, for
every legal ``N_TILES`` (>= 4) and ``MISR_LATENCY`` (the latency delays
sample, read and write alike). A stall of the source only lengthens the gap;
a stop only drops later slots; the analyses start after the drain, when every
write is done. The compaction rule also refuses a slot of the tile sampled in
the previous aligned clock (ERROR.STROBE), so even a broken TAM cannot make a
read meet a pending write. No forwarding is needed. A bound assertion keeps a
pending-write bit per tile (set by a pipeline read, cleared by the write at
the next edge) and fails on any port A read of a tile whose bit is set.

Compaction
==========

States: IDLE, ARMED (slots compact), DRAIN (two clocks: the last writes),
ANALYSE (the sweep of The analyses). A command written to CTRL and accepted
at edge E raises a pulse in the clock after E and acts at E + 1, the command
edge.

::

   edge     E0     E0+1          ...           X         X+1      X+2
   CTRL     [ARM]                              (STOP at X-1, or count)
   pulse    |=====|
   state    IDLE   ARMED ......................  DRAIN     DRAIN    IDLE or ANALYSE
   slots           compact if sampled at E0+2 .. X (.. X-1 for STOP)
   writes                                                  ...      last write <= X+2
   STATUS                                                           COMPACT_END, IRQ DONE

- ARM accepted at E0 (legal: not BUSY, TILE_MASK not 0). At E0 + 1:
  TILE_MASK (as ACTIVE_MAP), LANE_MASK, SEED, SHIFT_COUNT and MODE are
  latched; the valid vector clears (every signature is the seed);
  SLOT_COUNT, COMPACT_END, BY_COUNT and every analysis result (FAIL_MAP,
  OUTLIER_MAP, MAJ_VALUE, VOTE, ANALYSED, MAJORITY, NO_MAJORITY) clear; the
  state becomes ARMED. The first compacted slot can have its sample edge at
  E0 + 2.
- STOP accepted at Es: it acts when the state is ARMED in the clock after
  the accept, and the stop is taken at X = Es + 1; a slot sampled at X is
  not compacted. A STOP accepted at the ARM's command edge E0 + 1 therefore
  ends the compaction at E0 + 2 with no slot compacted. In any other state
  STOP does nothing.
- Count end (SHIFT_COUNT not 0): the compaction of the slot that makes
  SLOT_COUNT equal SHIFT_COUNT ends the compaction at its sample edge X; that
  slot is compacted, later ones are not. A stop taken at the same edge wins
  (the slot is not compacted, BY_COUNT is 0). SHIFT_COUNT 0 means STOP only.
- A refused command's error bit is set at its accept edge; ERROR.STROBE and
  SLOT_COUNT change at the sample edge A of the slot concerned.
- At X the state becomes DRAIN; at X + 2, when the last compacted slot
  (sampled at X or earlier) is written, COMPACT_END and IRQ_STATUS.DONE are
  set, BY_COUNT tells the count end from a STOP, and the state becomes
  ANALYSE when MODE.AUTO_ANALYSE was latched at ARM, else IDLE.

So with SHIFT_COUNT set to the run's number of shift slots of the active
tiles, the MISR follows an engine or PRPG run and, with AUTO_ANALYSE, ends in
analysed results and an interrupt, with no software in the loop.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - quantity
     - clocks
   * - compaction end X to COMPACT_END
     - 2
   * - ARM accept E0 to the first possible sample edge
     - 2
   * - STOP accept to the stop edge X
     - 1

SLOT_COUNT counts compacted slots since ARM (saturating at 2^32 - 1). A
count end therefore needs SHIFT_COUNT <= 2^32 - 1 slots; a longer run ends
by STOP.

The analyses
============

CTRL.ANALYSE accepted at Ea (legal: not BUSY, ACTIVE_MAP not 0) starts the
analyses at the command edge S = Ea + 1; with AUTO_ANALYSE they start at
S = X + 2. Both run on the signatures in the RAM and the active map, in two
sweeps of port A over tiles 0 to N_TILES - 1. Inactive tiles are read but
skipped: no map bit, no count.

- At S: GOLDEN is latched; FAIL_MAP, OUTLIER_MAP, MAJ_VALUE, VOTE,
  ANALYSED, MAJORITY and NO_MAJORITY clear; the state becomes ANALYSE.
- Read j (j = 0 .. 2 N_TILES - 1) addresses tile ``j mod N_TILES`` in the
  clock ending at ``S + 1 + j``; the tile is processed at ``S + 2 + j``.
- Sweep 1 (j < N_TILES), golden compare and vote candidate, for each active
  tile t with signature s:

  - FAIL_MAP[t] = (s != GOLDEN);
  - ACTIVE_COUNT += 1;
  - majority-vote candidate (Boyer-Moore): if the vote counter is 0,
    MAJ_VALUE = s and the counter becomes 1; else if s = MAJ_VALUE the
    counter increments; else it decrements.

- Sweep 2 (j >= N_TILES), count: for each active tile t with signature s,
  MAJ_COUNT += 1 if s = MAJ_VALUE, else OUTLIER_MAP[t] = 1.
- End edge ``S + 2 N_TILES + 1``: the last tile is processed;
  MAJORITY = (2 x MAJ_COUNT > ACTIVE_COUNT), NO_MAJORITY its inverse,
  ANALYSED and IRQ_STATUS.ANALYSED are set, and the state becomes IDLE.

.. list-table:: Lengths (clocks)
   :header-rows: 1
   :widths: 50 50

   * - span
     - clocks
   * - analysis start S to end edge
     - ``2 x N_TILES + 1``
   * - ANALYSE accept edge to end edge
     - ``2 x N_TILES + 2``
   * - compaction end X to end edge (AUTO_ANALYSE)
     - ``2 x N_TILES + 3``
   * - ARM accept E0 to end edge, count end at sample edge X (AUTO_ANALYSE)
     - ``X - E0 + 2 x N_TILES + 3``

The vote finds the signature that more than half of the active tiles hold,
if there is one: sweep 1 leaves it as the candidate, sweep 2 counts it. With
a majority, MAJ_VALUE is the good tiles' signature, and OUTLIER_MAP holds the
faulty tiles, located without a stored golden value. With no majority
(no signature on more than half of the active tiles; for example two active
tiles that differ), NO_MAJORITY is 1, and MAJ_VALUE, MAJ_COUNT and
OUTLIER_MAP describe the vote's last candidate, which locates nothing.

Example, 5 active tiles with signatures A, B, A, C, A (tiles 0 to 4). Sweep
1: tile 0 makes A the candidate (counter 1), tile 1 differs (0), tile 2 makes
A the candidate again (1), tile 3 differs (0), tile 4 makes A the candidate
(1). Sweep 2: MAJ_COUNT 3, OUTLIER_MAP 0b01010, ACTIVE_COUNT 5, 2 x 3 > 5:
MAJORITY. With GOLDEN = A, FAIL_MAP is also 0b01010. With 4 active tiles A,
B, C, A the candidate ends as C (counter 1, 0, 1, 0), MAJ_COUNT is 1,
OUTLIER_MAP 0b1011 and NO_MAJORITY is 1, although A is the most frequent.

Signature window
================

SIG_INDEX selects a tile; SIG_VALUE reads its signature through port B at
any time, armed, draining or analysing too. A read of SIG_VALUE accepted at
edge E returns the tile's signature after edge E - 2: the RAM entry after
every write at E - 2 or earlier, or the latched seed while its valid bit is 0
(from the ARM edge, which seeds every tile). A signature is written whole, so
a read is never torn. SIG_INDEX at or above ``N_TILES`` reads 0.

``ctl_stall_o`` is high in the clock after a SIG_INDEX write is accepted (the
port B read of the new tile is registered at the next edge), and low
otherwise, so a back-to-back read sees the new tile.

Registers
=========

32-bit registers at byte offsets, with the engine's slave conventions: every
accepted request (CYC, STB, ``ctl_stall_o`` low) is acknowledged one clock
later, back-to-back requests are accepted, ``ctl_sel_i`` is honoured on
writes, any offset not listed answers ERR, and writes to read-only registers
are acknowledged and ignored. Read data is the register's value in the clock
of the accept (the flops after the edge before it).

.. list-table::
   :header-rows: 1
   :widths: 8 15 8 17 52

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x00
     - ID
     - RO
     - 0x4D530100
     - [31:16] 0x4D53 ("MS"), [15:8] major version 1, [7:0] minor version 0
   * - 0x04
     - CONFIG
     - RO
     - parameters
     - [7:0] N_TILES, [11:8] TAM_W, [13:12] MISR_LATENCY, [21:16] SIG_W
   * - 0x08
     - CTRL
     - WO
     - 0
     - [0] ARM, [1] STOP, [2] ANALYSE; reads 0. With several bits set only
       the first of STOP, ARM, ANALYSE acts
   * - 0x0C
     - STATUS
     - RO
     - 0
     - [0] BUSY, [1] ARMED, [2] DRAIN, [3] ANALYSING, [4] COMPACT_END,
       [5] BY_COUNT, [6] ANALYSED, [7] MAJORITY, [8] NO_MAJORITY,
       [9] ANY_FAIL
   * - 0x10
     - ERROR
     - W1C
     - 0
     - [0] ARM_BUSY, [1] ARM_EMPTY, [2] ANALYSE_BUSY, [3] ANALYSE_EMPTY,
       [4] STROBE
   * - 0x14
     - IRQ_EN
     - RW
     - 0
     - [0] DONE, [1] ERROR, [2] ANALYSED
   * - 0x18
     - IRQ_STATUS
     - W1C / RO
     - 0
     - [0] DONE (W1C, set at every compaction end), [1] ERROR (RO, OR of
       ERROR), [2] ANALYSED (W1C, set at every analysis end)
   * - 0x20
     - SEED
     - RW
     - 0
     - [SIG_W-1:0] starting signature of every tile; upper bits read 0
   * - 0x24
     - GOLDEN
     - RW
     - 0
     - [SIG_W-1:0] expected signature of every active tile
   * - 0x28
     - SHIFT_COUNT
     - RW
     - 0
     - compacted slots after which the compaction ends; 0 = STOP only
   * - 0x2C
     - MODE
     - RW
     - 0
     - [0] AUTO_ANALYSE: analyse at every compaction end
   * - 0x30, 0x34
     - TILE_MASK0, 1
     - RW
     - 0
     - tiles 31..0, 63..32; bits at or above N_TILES read 0
   * - 0x38
     - LANE_MASK
     - RW
     - all TAM_W lanes
     - [TAM_W-1:0] 1 = the lane enters the signature; upper bits read 0
   * - 0x40, 0x44
     - FAIL_MAP0, 1
     - RO
     - 0
     - golden compare: active tiles whose signature differs from GOLDEN
   * - 0x48, 0x4C
     - OUTLIER_MAP0, 1
     - RO
     - 0
     - vote: active tiles whose signature differs from MAJ_VALUE
   * - 0x58, 0x5C
     - ACTIVE_MAP0, 1
     - RO
     - 0
     - TILE_MASK latched at ARM
   * - 0x60
     - SLOT_COUNT
     - RO
     - 0
     - compacted slots since ARM, saturating
   * - 0x64
     - MAJ_VALUE
     - RO
     - 0
     - [SIG_W-1:0] vote candidate: the majority signature when MAJORITY
   * - 0x68
     - VOTE
     - RO
     - 0
     - [6:0] MAJ_COUNT (active tiles holding MAJ_VALUE), [22:16]
       ACTIVE_COUNT (active tiles counted by the analysis)
   * - 0x70
     - SIG_INDEX
     - RW
     - 0
     - [5:0] tile whose signature SIG_VALUE shows
   * - 0x74
     - SIG_VALUE
     - RO
     - 0
     - [SIG_W-1:0] signature of tile SIG_INDEX (Signature window)

Offsets follow the engine's where the meaning is the same (CTRL, STATUS,
ERROR, IRQ, TILE_MASK, FAIL_MAP, ACTIVE_MAP).

STATUS: BUSY = an ARM or ANALYSE pulse is pending, or the state is not IDLE;
ARMED, DRAIN and ANALYSING are the states; COMPACT_END (a compaction has
ended since the last ARM) and BY_COUNT are set at X + 2 and cleared at the
ARM edge; ANALYSED, MAJORITY and NO_MAJORITY are set at the analysis end edge
and cleared at the ARM edge and the analysis start; ANY_FAIL is FAIL_MAP not
0, live. A flop that changes at edge E reads the new value from a read
accepted at E + 1: BUSY reads 1 from a read accepted at E0 + 1.

SEED, GOLDEN, SHIFT_COUNT, MODE, TILE_MASK and LANE_MASK may be written at
any time; SEED, SHIFT_COUNT, MODE, TILE_MASK and LANE_MASK take effect at the
next ARM, GOLDEN at the next analysis start.
``irq_o = (IRQ_STATUS.DONE & IRQ_EN.DONE) | (IRQ_STATUS.ERROR & IRQ_EN.ERROR)
| (IRQ_STATUS.ANALYSED & IRQ_EN.ANALYSED)``. In ERROR and the W1C bits of
IRQ_STATUS a new event wins over a write-one-to-clear in the same clock.

Errors and resets
=================

Error bits are sticky until written with one. A refused command changes
nothing else.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - event
     - outcome
   * - ARM while BUSY
     - ERROR.ARM_BUSY; the compaction or analysis in progress goes on
   * - ARM, not busy, with TILE_MASK 0
     - ERROR.ARM_EMPTY; nothing is armed, signatures and results unchanged
   * - ANALYSE while BUSY
     - ERROR.ANALYSE_BUSY; nothing changes
   * - ANALYSE, not busy, with ACTIVE_MAP 0 (no ARM since reset)
     - ERROR.ANALYSE_EMPTY; nothing runs
   * - TAM rule break while armed (Observation, Compaction rule)
     - ERROR.STROBE; that clock's slots are not compacted; the compaction
       goes on
   * - STOP while not ARMED
     - nothing
   * - ``rst_n`` low at any time (armed, draining, analysing)
     - every register and state at its reset value: IDLE, no pulse, no
       compaction, every signature reads 0 (valid vector and seed reset);
       after the release the MISR is idle and takes commands at once
   * - unmapped control address
     - ERR on the control slave

Every state ends on its own: ARMED by STOP or the count, DRAIN after two
clocks, ANALYSE after ``2 x N_TILES + 1``; so no input sequence hangs the
MISR, and a STOP or a reset always brings it back to IDLE.

Use with the engine and the PRPG
================================

- The wrappers are put into INTEST (or EXTEST) by the engine's serial
  controller or a TAP, as for any run.
- The first pattern of a run unloads what the chains held before it; after
  power-up that is unknown. Either run one pattern of the source before ARM
  (the chains then hold a known capture) or keep the unknown out with
  LANE_MASK.
- For a PRPG run of P patterns, L shift beats and n active tiles (the same
  mask in both), set SHIFT_COUNT = P x L x n: the count end falls on the run's
  last shift slot. An engine inward run gives the same count; an outward run
  too (update beats do not compact).
- The golden signature of a good tile, where one is wanted, comes from a
  model of the tile or from a known-good part; the vote needs none.

Bound assertions
================

``sva/herd_tam_misr_sva.sv`` is bound into ``herd_tam_misr`` for Verilator
runs. Control slave: no ACK or ERR without an accepted request one clock
earlier, ACK and ERR exclusive, stall only in the clock after a SIG_INDEX
write, sticky error bits stay set until written with one. Signature store:
a pending-write bit per tile, set by a pipeline read and cleared by its
write; no port A read of a tile whose bit is set, every pending write done at
the next edge, no write of a tile without its read at the edge before,
writes only in ARMED or DRAIN, analysis reads only with no write pending. Compaction: no compacted slot
outside ARMED, none of a tile outside the active map, no two compacted slots
of one tile in consecutive clocks; SLOT_COUNT never above a non-zero
SHIFT_COUNT; COMPACT_END exactly two edges after the compaction end.
Analyses: the end edge exactly ``2 x N_TILES + 1`` edges after the start;
MAJORITY and NO_MAJORITY never both 1; map bits only for active tiles.

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - module
     - role
   * - ``herd_tam_misr``
     - top: reset synchroniser and the units below
   * - ``herd_tam_misr_regs``
     - control slave, register file, command checks, sticky errors,
       interrupt, window stall
   * - ``herd_tam_misr_obs``
     - shift-slot encoder, ``MISR_LATENCY`` alignment, WPO mux, compaction
       rule, sample stage
   * - ``herd_tam_misr_seq``
     - states, latched configuration, slot counter and count end, drain,
       analysis sweep addresses
   * - ``herd_tam_misr_sig``
     - signature RAM, valid vector and seed, RMW merge, port A mux, window
       port
   * - ``herd_tam_misr_vote``
     - golden compare, majority vote, fail and outlier maps, counts
   * - ``herd_tam_misr_ram``
     - RAM wrapper: one write port, two synchronous read ports, flops
   * - ``herd_tam_misr_pkg``
     - register offsets and fields, the polynomial table, structs between
       units
   * - ``herd_tam_rst_sync``
     - reset synchroniser (shared with the other tops)

Types ``wpc_t`` and the limits (``MAX_TILES``, ``TILE_IDX_W``,
``MAX_TAM_W``, ``CTL_ADR_W``) come from ``herd_tam_pkg``.
