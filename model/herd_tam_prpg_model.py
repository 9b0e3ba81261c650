"""herd_tam_prpg reference model, written from the PRPG chapter of the
specification, and the generator of the PRPG tests' input files.

Usage:
  python3 model/herd_tam_prpg_model.py --check
  python3 model/herd_tam_prpg_model.py --case tests/cases/<case> --out <rundir>

--check proves the chapter's tables: each polynomial primitive (the order of
x, and the order of the LFSR's own step as a matrix, both equal to 2^W - 1),
the period at W = 16 by stepping through every state, each lane's phase by a
discrete logarithm and by jumping the sequence, every lane separation and
the stated shift for every width and TAM_W, and the chapter's examples.
--case writes, for $readmemh: script.hex (the testbench's command stream,
five words a command) and trace.hex (every issued slot of every run the
script starts: WPI, tile and strobe), and at chip level mem.hex (the engine's
pattern memory) and cells.hex (every tile's core scan cells after each PRPG
run); and, for people, script.txt and expected.txt. Standard library only.
"""

import argparse
import copy
import os
import random
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import herd_tam_model as engine  # noqa: E402

# ---------------------------------------------------------------------------
# The chapter's figures
# ---------------------------------------------------------------------------

WIDTHS = (16, 24, 32)
# Taps k of the maximum-length table (stage k is G[k-1]) and the feedback
# mask of G the chapter derives from them.
TAPS = {16: (16, 15, 13, 4), 24: (24, 23, 22, 17), 32: (32, 22, 2, 1)}
FEEDBACK_MASK = {16: 0xD008, 24: 0xE10000, 32: 0x80200003}
# Phase-shifter stages of G for lanes 0..7, and the lane phases.
PS_STAGES = {
    16: ((0, 8, 10), (0, 5, 7), (1, 14, 15), (1, 5, 12), (2, 6, 15),
         (2, 6, 14), (3, 7, 11), (3, 12, 13)),
    24: ((0, 11, 19), (15, 18, 22), (7, 10, 23), (3, 12, 17), (2, 4, 9),
         (14, 16, 20), (5, 6, 21), (1, 8, 13)),
    32: ((4, 27, 31), (2, 8, 30), (0, 24, 25), (3, 13, 28), (11, 19, 29),
         (6, 22, 23), (5, 9, 12), (15, 18, 20)),
}
PS_PHASES = {
    16: (41907, 8895, 58538, 25223, 49576, 17458, 816, 34076),
    24: (9673147, 1359058, 13896172, 5504290, 11675761, 3080682, 16033314,
         7957314),
    32: (336917171, 2489997279, 1407108799, 3568722868, 876495079,
         3021884065, 1940632712, 4095559436),
}
# Minimum lane separation (beats) for TAM_W = 2..8.
MIN_SEPARATION = {
    16: (32523, 15892, 15892, 7669, 7669, 7669, 7669),
    24: (8314089, 4223025, 4145232, 2002614, 1721624, 1721624, 1715833),
    32: (2141887187, 1070191628, 1063161598, 530613720, 530613720,
         530613720, 526836568),
}
STATED_SHIFT = {16: 7669, 24: 1715833, 32: 526836568}
# The chapter's examples: (W, TAM_W, SEED, states, wpi values).
EXAMPLES = (
    (16, 8, 0xACE1, (0xACE1, 0x59C3, 0xB386, 0x670C, 0xCE18, 0x9C31),
     (0xAE, 0x90, 0x63, 0x54, 0xB1, 0xD4)),
    (32, 8, 0x1, (0x1, 0x3, 0x6, 0xD, 0x1B, 0x36),
     (0x04, 0x04, 0x02, 0x0E, 0x0D, 0x43)),
)
MAX_RUN_BEATS = 0xFFFF * 0xFFF

# Registers (chapter, Registers).
REG = {
    "ID": 0x00, "CONFIG": 0x04, "CTRL": 0x08, "STATUS": 0x0C, "ERROR": 0x10,
    "IRQ_EN": 0x14, "IRQ_STATUS": 0x18, "GEN_CONFIG": 0x1C, "SEED": 0x20,
    "PAT_COUNT": 0x24, "SHIFT_BEATS": 0x28, "TILE_MASK0": 0x30,
    "TILE_MASK1": 0x34, "LFSR": 0x40, "RUN_CYCLES": 0x60,
}
ID_VALUE = 0x50520100
CTRL_START, CTRL_ABORT = 1, 2
ST_BUSY, ST_RUN_END, ST_ABORTED, ST_ENG_BUSY = 1, 2, 4, 8
(ERR_START_BUSY, ERR_START_ENGINE, ERR_EMPTY_MASK, ERR_ZERO_COUNT,
 ERR_ZERO_BEATS, ERR_ZERO_SEED, ERR_COLLISION) = (1 << i for i in range(7))
ERR_ALL = 0x7F
IRQ_DONE, IRQ_ERROR = 1, 2
# Fixed overhead C of a completed run; the first slot issues at E0 + 2.
RUN_OVERHEAD = 2
FIRST_ISSUE = 2

# Strobe kinds in trace.hex (and the wpc_t bit each one drives).
K_NONE, K_SHIFT, K_CAPTURE = 0, 1, 2


def ceil_div(num, den):
    return -(-num // den)


# ---------------------------------------------------------------------------
# Generator: LFSR and phase shifter
# ---------------------------------------------------------------------------

def lfsr_step(state, width):
    """G'[0] = XOR of G[k - 1] over the taps, G'[i] = G[i - 1]."""
    feedback = 0
    for tap in TAPS[width]:
        feedback ^= (state >> (tap - 1)) & 1
    return ((state << 1) | feedback) & ((1 << width) - 1)


def beat_value(state, width, tam_w):
    """WPI of a shift beat driven from G = state: lane s is the XOR of the
    lane's stages."""
    value = 0
    for lane in range(tam_w):
        bit = 0
        for stage in PS_STAGES[width][lane]:
            bit ^= (state >> stage) & 1
        value |= bit << lane
    return value


def lfsr_jump(state, width, steps):
    """G after `steps` steps, by squaring the step as a GF(2) matrix."""
    columns = step_matrix(width)
    result = state
    power = columns
    steps %= (1 << width) - 1
    while steps:
        if steps & 1:
            result = mat_apply(power, result)
        power = mat_mul(power, power)
        steps >>= 1
    return result


def step_matrix(width):
    """The step as columns: column i is the image of the unit state 1 << i."""
    return [lfsr_step(1 << i, width) for i in range(width)]


def mat_apply(columns, vector):
    out = 0
    index = 0
    while vector:
        if vector & 1:
            out ^= columns[index]
        vector >>= 1
        index += 1
    return out


def mat_mul(outer, inner):
    """Columns of outer * inner (inner applied first)."""
    return [mat_apply(outer, column) for column in inner]


def mat_power(columns, exponent, width):
    result = [1 << i for i in range(width)]
    power = columns
    while exponent:
        if exponent & 1:
            result = mat_mul(power, result)
        power = mat_mul(power, power)
        exponent >>= 1
    return result


# ---------------------------------------------------------------------------
# GF(2) polynomial arithmetic for the proofs (polynomials as integers)
# ---------------------------------------------------------------------------

def poly_mulmod(left, right, modulus):
    degree = modulus.bit_length() - 1
    out = 0
    while right:
        if right & 1:
            out ^= left
        right >>= 1
        left <<= 1
        if (left >> degree) & 1:
            left ^= modulus
    return out


def poly_powmod(base, exponent, modulus):
    out = 1
    while exponent:
        if exponent & 1:
            out = poly_mulmod(out, base, modulus)
        base = poly_mulmod(base, base, modulus)
        exponent >>= 1
    return out


def prime_factors(number):
    factors = {}
    divisor = 2
    while divisor * divisor <= number:
        while number % divisor == 0:
            factors[divisor] = factors.get(divisor, 0) + 1
            number //= divisor
        divisor += 1
    if number > 1:
        factors[number] = factors.get(number, 0) + 1
    return factors


def recurrence_poly(width):
    """Characteristic polynomial of a(j) = XOR a(j - k): x^W + sum x^(W-k)."""
    poly = 1 << width
    for tap in TAPS[width]:
        poly |= 1 << (width - tap)
    return poly


def table_poly(width):
    """The chapter's polynomial, taps as exponents, plus 1."""
    poly = 1
    for tap in TAPS[width]:
        poly |= 1 << tap
    return poly


def is_primitive(poly, width):
    period = (1 << width) - 1
    if poly_powmod(2, period, poly) != 1:
        return False
    return all(poly_powmod(2, period // q, poly) != 1
               for q in prime_factors(period))


def discrete_log(value, modulus, period):
    """n with x^n = value mod modulus (Pohlig-Hellman, baby-step giant-step
    in each prime-power subgroup; every period here is smooth)."""
    residues, moduli = [], []
    for prime, power in prime_factors(period).items():
        order = prime ** power
        base = poly_powmod(2, period // order, modulus)
        target = poly_powmod(value, period // order, modulus)
        steps = int(order ** 0.5) + 1
        table = {}
        current = 1
        for index in range(steps):
            table.setdefault(current, index)
            current = poly_mulmod(current, base, modulus)
        giant = poly_powmod(base, order - steps % order, modulus)
        current = target
        for index in range(steps + 1):
            if current in table:
                residues.append((index * steps + table[current]) % order)
                moduli.append(order)
                break
            current = poly_mulmod(current, giant, modulus)
        else:
            raise ValueError("no discrete logarithm")
    result = 0
    for residue, order in zip(residues, moduli):
        rest = period // order
        result += residue * rest * pow(rest, -1, order)
    return result % period


def lane_phase(width, lane):
    """Phase of lane s: XOR of G_j[i] = a(j - i) over its stages is
    a(j + phase), i.e. x^phase = sum of x^-i modulo the recurrence."""
    period = (1 << width) - 1
    modulus = recurrence_poly(width)
    x_inverse = poly_powmod(2, period - 1, modulus)
    value = 0
    for stage in PS_STAGES[width][lane]:
        value ^= poly_powmod(x_inverse, stage, modulus)
    return discrete_log(value, modulus, period)


def separations(phases, period, tam_w):
    """Smallest min(d, P - d) over the lane pairs of the first tam_w lanes."""
    best = None
    for first in range(tam_w):
        for second in range(first + 1, tam_w):
            shift = (phases[second] - phases[first]) % period
            sep = min(shift, period - shift)
            best = sep if best is None else min(best, sep)
    return best


def check_tables(log):
    """Every proof of --check; returns the number of failures."""
    failures = 0

    def verdict(ok, what):
        nonlocal failures
        log(("ok   " if ok else "FAIL ") + what)
        if not ok:
            failures += 1

    for width in WIDTHS:
        period = (1 << width) - 1
        mask = sum(1 << (tap - 1) for tap in TAPS[width])
        verdict(mask == FEEDBACK_MASK[width],
                f"W={width}: feedback mask 0x{mask:X} is the chapter's")
        verdict(is_primitive(recurrence_poly(width), width)
                and is_primitive(table_poly(width), width),
                f"W={width}: polynomial primitive (order of x is {period})")
        columns = step_matrix(width)
        identity = [1 << i for i in range(width)]
        order_ok = mat_power(columns, period, width) == identity and all(
            mat_power(columns, period // q, width) != identity
            for q in prime_factors(period))
        verdict(order_ok, f"W={width}: the LFSR step has order {period} "
                          "(every non-zero seed has that period)")
        log(f"FIGURE: prpg_lfsr{width}_period = {period} states "
            f"(chapter 2^{width} - 1 = {period})")
        phases = [lane_phase(width, lane) for lane in range(8)]
        verdict(tuple(phases) == PS_PHASES[width],
                f"W={width}: lane phases {phases} are the chapter's")
        # The phases once more, from the sequence itself: lane s in beat j
        # is a(j + phase_s), a(n) = G_n[0], with G_n by matrix jumps.
        rng = random.Random(width)
        seed = rng.getrandbits(width) | 1
        state = seed
        jumped = {lane: lfsr_jump(seed, width, phases[lane])
                  for lane in range(8)}
        seq_ok = True
        for _ in range(300):
            value = beat_value(state, width, 8)
            for lane in range(8):
                if ((value >> lane) & 1) != (jumped[lane] & 1):
                    seq_ok = False
                jumped[lane] = lfsr_step(jumped[lane], width)
            state = lfsr_step(state, width)
        verdict(seq_ok, f"W={width}: every lane is a(j + phase) for 300 beats "
                        f"from seed 0x{seed:X}")
        for tam_w in range(2, 9):
            sep = separations(phases, period, tam_w)
            table = MIN_SEPARATION[width][tam_w - 2]
            verdict(sep == table and sep >= STATED_SHIFT[width],
                    f"W={width} TAM_W={tam_w}: minimum separation {sep} "
                    f"(chapter {table}, stated shift {STATED_SHIFT[width]})")
            log(f"FIGURE: prpg_separation_w{width}_tam{tam_w} = {sep} beats "
                f"(stated shift >= {STATED_SHIFT[width]})")
        distinct = all(len(set(PS_STAGES[width][lane])) == 3
                       and max(PS_STAGES[width][lane]) < width
                       for lane in range(8))
        verdict(distinct, f"W={width}: each lane XORs three distinct stages of G")
    verdict(STATED_SHIFT[32] > MAX_RUN_BEATS,
            f"W=32: stated shift exceeds the longest run ({MAX_RUN_BEATS} beats)")

    # W = 16 exhaustively: one full period from seed 1 visits every non-zero
    # state once, and every lane pair is exactly the computed shift apart.
    width, period = 16, (1 << 16) - 1
    state = 1
    seen = set()
    lanes = [[] for _ in range(8)]
    for _ in range(period):
        seen.add(state)
        value = beat_value(state, width, 8)
        for lane in range(8):
            lanes[lane].append((value >> lane) & 1)
        state = lfsr_step(state, width)
    verdict(state == 1 and len(seen) == period and 0 not in seen,
            "W=16: stepping from seed 1 visits all 65535 non-zero states and "
            "returns after exactly 65535 steps")
    pair_ok = True
    for first in range(8):
        for second in range(first + 1, 8):
            shift = (PS_PHASES[16][second] - PS_PHASES[16][first]) % period
            seq_a, seq_b = lanes[first], lanes[second]
            if any(seq_b[j] != seq_a[(j + shift) % period] for j in range(period)):
                pair_ok = False
            if seq_a == seq_b:
                pair_ok = False
    verdict(pair_ok, "W=16: over the whole period lane_b(j) = lane_a(j + d) "
                     "for every lane pair")

    # The chapter's timing example: N_TILES 4, L 2, P 1, tile 2 inactive.
    prpg = Prpg(4, 8, 8, 16)
    slots, end_state = prpg.slots(0xACE1, 1, 2, 0b1011)
    want = [(0, K_SHIFT), (1, K_SHIFT), (2, K_NONE), (3, K_SHIFT)] * 2 + [
        (0, K_CAPTURE), (1, K_CAPTURE), (2, K_NONE), (3, K_CAPTURE)]
    g_1 = lfsr_step(0xACE1, 16)
    wpi_ok = [wpi for wpi, _, _, _ in slots] == (
        [beat_value(0xACE1, 16, 8)] * 4 + [beat_value(g_1, 16, 8)] * 8)
    verdict([(tile, kind) for _, tile, kind, _ in slots] == want and wpi_ok
            and prpg.run_time(1, 2) == 14 and end_state == lfsr_step(g_1, 16),
            "the chapter's timing example: 12 slots, Eend = E0 + 14, G ends at G_2")
    for width, tam_w, seed, states, values in EXAMPLES:
        got_states, got_values = [], []
        state = seed
        for _ in states:
            got_states.append(state)
            got_values.append(beat_value(state, width, tam_w))
            state = lfsr_step(state, width)
        verdict(tuple(got_states) == states and tuple(got_values) == values,
                f"W={width} SEED=0x{seed:X}: the chapter's example states "
                "and wpi values")
    return failures


# ---------------------------------------------------------------------------
# The run (chapter, The run, Timing, Abort and reset)
# ---------------------------------------------------------------------------

class Prpg:
    """Parameters of one PRPG and its run model."""

    def __init__(self, n_tiles=16, tam_w=8, chain_len=256, prpg_w=32):
        if prpg_w not in WIDTHS or not 4 <= n_tiles <= 64 or not 1 <= tam_w <= 8:
            raise ValueError("parameters outside the chapter's ranges")
        self.n_tiles = n_tiles
        self.tam_w = tam_w
        self.chain_len = chain_len
        self.prpg_w = prpg_w
        self.all_tiles = (1 << n_tiles) - 1

    @property
    def reset_beats(self):
        return ceil_div(self.chain_len, self.tam_w)

    @property
    def config_word(self):
        return self.n_tiles | (self.tam_w << 8) | ((self.chain_len & 0xFFFF) << 16)

    def run_time(self, pat_count, shift_beats):
        return self.n_tiles * pat_count * (shift_beats + 1) + RUN_OVERHEAD

    def slots(self, seed, pat_count, shift_beats, mask, issued=None):
        """Every slot a run issues, [(wpi, tile, kind, beat j)], and G at the
        end. With `issued`, only the first `issued` slots (an abort)."""
        n_tiles = self.n_tiles
        total = n_tiles * pat_count * (shift_beats + 1)
        if issued is None:
            issued = total
        state = seed
        beat_j = 0
        wpi = 0
        out = []
        for slot in range(issued):
            tile = slot % n_tiles
            beat = (slot // n_tiles) % (shift_beats + 1)
            if beat < shift_beats and tile == 0:
                # First slot of a shift beat: the beat's value is taken from
                # G, then G steps.
                wpi = beat_value(state, self.prpg_w, self.tam_w)
                state = lfsr_step(state, self.prpg_w)
                beat_j += 1
            active = (mask >> tile) & 1
            kind = K_NONE if not active else (K_SHIFT if beat < shift_beats
                                              else K_CAPTURE)
            out.append((wpi, tile, kind, beat_j - 1))
        return out, state

    def abort_issued(self, pat_count, shift_beats, abort_rel):
        """Slots issued when ABORT is accepted at E0 + abort_rel: the abort is
        taken at Ax = Ea + 1 if a slot would issue there (I0 <= Ax <= the last
        issue edge); returns (issued, aborted, run_cycles)."""
        total = self.n_tiles * pat_count * (shift_beats + 1)
        ax_rel = abort_rel + 1
        if FIRST_ISSUE <= ax_rel <= FIRST_ISSUE + total - 1:
            return ax_rel - FIRST_ISSUE, True, ax_rel
        return total, False, total + RUN_OVERHEAD


def wpi_history(slots):
    """The WPI value of each shift beat j of a run."""
    beats = {}
    for wpi, _, kind, beat_j in slots:
        beats.setdefault(beat_j, wpi)
    return [beats[j] for j in sorted(beats)]


# ---------------------------------------------------------------------------
# Test generation
# ---------------------------------------------------------------------------

# Unit testbench commands (tb/prpg/tb_prpg.sv decodes the same numbers).
(U_END, U_CONFIG, U_WR, U_RD, U_WRERR, U_RDERR, U_WAIT, U_ENG, U_ARM,
 U_WAITEND, U_SYNC, U_ENGPULSE, U_ACCEPTCHK, U_RESET, U_IRQ, U_RUNTIME,
 U_PRINT, U_BQ, U_BGO, U_FIGURE, U_COLLCHK, U_RESETAT, U_WRLOST, U_IRQAT,
 U_RAWBUS) = range(25)
# U_RAWBUS request bits: WE, CYC, STB.
RAW_WE, RAW_CYC, RAW_STB = 1, 2, 4
# U_ENG modes: engine-side traffic driven by the bench every clock.
ENG_QUIET, ENG_WPI, ENG_SINGLE, ENG_ANY = 0, 1, 2, 3
# U_SYNC references; an access after a START's own access can be accepted
# at E0 + 3 at the earliest.
SYNC_RUN, SYNC_NEXT = 0, 1
SYNC_MIN = 3
# U_FIGURE kinds.
FIG_PERIOD, FIG_CONTINUE = 0, 1
# wpc_t bits of one tile: {shift, capture, update}.
WPC_SHIFT, WPC_CAPTURE, WPC_UPDATE = 4, 2, 1

# Chip testbench commands (tb/prpg/herd_tam_prpg_chip_tb.sv).
(X_END, X_CONFIG, X_CHAIN, X_SPLIT, X_EWR, X_ERD, X_PWR, X_PRD,
 X_EWAITIDLE, X_EARM, X_EWAITIRQ, X_ERUNTIME, X_PARM, X_PWAITEND,
 X_PRUNTIME, X_DIAGCHK, X_CELLCHK, X_PRINT, X_WAIT, X_EBUSY,
 X_NOPRPG) = range(21)

SCRIPT_CMDS = 4096


class Script:
    def __init__(self, end_op):
        self.cmds = []
        self.end_op = end_op

    def add(self, op, a0=0, a1=0, a2=0, a3=0, note=""):
        self.cmds.append((op, a0 & 0xFFFFFFFF, a1 & 0xFFFFFFFF,
                          a2 & 0xFFFFFFFF, a3 & 0xFFFFFFFF, note))

    def write(self, out_dir):
        cmds = self.cmds + [(self.end_op, 0, 0, 0, 0, "end")]
        if len(cmds) > SCRIPT_CMDS:
            sys.exit(f"script of {len(cmds)} commands exceeds {SCRIPT_CMDS}")
        with open(os.path.join(out_dir, "script.hex"), "w") as hex_file:
            for cmd in cmds:
                hex_file.write(" ".join(f"{w:08x}" for w in cmd[:5]) + "\n")
            hex_file.write("00000000 00000000 00000000 00000000 00000000\n"
                           * (SCRIPT_CMDS - len(cmds)))
        with open(os.path.join(out_dir, "script.txt"), "w") as txt:
            for index, cmd in enumerate(cmds):
                txt.write(f"{index:5d} op={cmd[0]:2d} "
                          + " ".join(f"{w:08x}" for w in cmd[1:5])
                          + f"  {cmd[5]}\n")


class Regs:
    """The register file as software sees it (chapter, Registers, Errors)."""

    def __init__(self, prpg):
        self.prpg = prpg
        self.seed = 1
        self.pat_count = 0
        self.shift_beats = prpg.reset_beats & 0xFFF
        self.mask = 0
        self.error = 0
        self.irq_en = 0
        self.done = 0
        self.status = 0
        self.lfsr = 1
        self.run_cycles = 0

    def reset(self):
        self.__init__(self.prpg)

    def write_merge(self, old, data, sel):
        mask = 0
        for byte in range(4):
            if (sel >> byte) & 1:
                mask |= 0xFF << (8 * byte)
        return (old & ~mask) | (data & mask)

    def read_value(self, name, eng_busy=0):
        prpg = self.prpg
        width_mask = (1 << prpg.prpg_w) - 1
        if name == "ID":
            return ID_VALUE
        if name == "CONFIG":
            return prpg.config_word
        if name == "CTRL":
            return 0
        if name == "STATUS":
            return self.status | (ST_ENG_BUSY if eng_busy else 0)
        if name == "ERROR":
            return self.error
        if name == "IRQ_EN":
            return self.irq_en
        if name == "IRQ_STATUS":
            return self.done | (IRQ_ERROR if self.error else 0)
        if name == "GEN_CONFIG":
            return prpg.prpg_w
        if name == "SEED":
            return self.seed & width_mask
        if name == "PAT_COUNT":
            return self.pat_count
        if name == "SHIFT_BEATS":
            return self.shift_beats
        if name == "TILE_MASK0":
            return self.mask & 0xFFFFFFFF
        if name == "TILE_MASK1":
            return (self.mask >> 32) & 0xFFFFFFFF
        if name == "LFSR":
            return self.lfsr
        if name == "RUN_CYCLES":
            return self.run_cycles
        raise KeyError(name)

    def write(self, name, data, sel=0xF):
        """A write while idle; returns True when it changed a register the
        model tracks (for the testbench nothing more is needed)."""
        prpg = self.prpg
        width_mask = (1 << prpg.prpg_w) - 1
        if name == "SEED":
            merged = self.write_merge(self.seed, data, sel) & width_mask
            if merged == 0:
                self.error |= ERR_ZERO_SEED
            else:
                self.seed = merged
        elif name == "PAT_COUNT":
            self.pat_count = self.write_merge(self.pat_count, data, sel) & 0xFFFF
        elif name == "SHIFT_BEATS":
            self.shift_beats = self.write_merge(self.shift_beats, data, sel) & 0xFFF
        elif name == "TILE_MASK0":
            low = self.write_merge(self.mask & 0xFFFFFFFF, data, sel)
            self.mask = ((self.mask & ~0xFFFFFFFF) | low) & prpg.all_tiles
        elif name == "TILE_MASK1":
            high = self.write_merge((self.mask >> 32) & 0xFFFFFFFF, data, sel)
            self.mask = ((self.mask & 0xFFFFFFFF) | (high << 32)) & prpg.all_tiles
        elif name == "IRQ_EN":
            self.irq_en = self.write_merge(self.irq_en, data, sel) & 3
        elif name == "ERROR":
            if sel & 1:
                self.error &= ~(data & ERR_ALL)
        elif name == "IRQ_STATUS":
            if sel & 1:
                self.done &= ~(data & IRQ_DONE)

    def start_errors(self, eng_busy=0):
        """Error bits a START from idle raises (none: it runs)."""
        if eng_busy:
            return ERR_START_ENGINE
        errors = 0
        if self.mask & self.prpg.all_tiles == 0:
            errors |= ERR_EMPTY_MASK
        if self.pat_count == 0:
            errors |= ERR_ZERO_COUNT
        if self.shift_beats == 0:
            errors |= ERR_ZERO_BEATS
        return errors

    def irq(self):
        return int(bool((self.done & self.irq_en & IRQ_DONE)
                        or (self.error and self.irq_en & IRQ_ERROR)))


class UnitBench:
    """One unit test: the script, the trace and the register model."""

    def __init__(self, case):
        self.case = case
        self.prpg = Prpg(case.get("n_tiles", 16), case.get("tam_w", 8),
                         case.get("chain_len", 256), case.get("prpg_w", 32))
        self.rng = random.Random(case.get("seed", 1))
        self.sc = Script(U_END)
        self.trace = []
        self.trace_words = case.get("trace_words", 1 << 16)
        self.regs = Regs(self.prpg)
        self.expected_txt = []
        self.eng_busy = 0
        self.eng_mode = (ENG_QUIET, 0, 0)
        self.runs = 0
        prpg = self.prpg
        self.sc.add(U_CONFIG, prpg.n_tiles, prpg.tam_w, prpg.chain_len,
                    prpg.prpg_w, note="parameters the script assumes")

    # ------------------------------------------------------------ registers
    def wr(self, name, data, sel=0xF, note=""):
        # The bench reads byte enables 0 as 0xF unless a3 says they are
        # literal: a write with no byte enabled.
        self.sc.add(U_WR, REG[name], data, sel, 1 if sel == 0 else 0,
                    note=note or f"write {name}")
        self.regs.write(name, data, sel)

    def rd(self, name, expected=None, mask=0xFFFFFFFF, note=""):
        if expected is None:
            expected = self.regs.read_value(name, self.eng_busy)
        self.sc.add(U_RD, REG[name], expected, mask, note=note or f"read {name}")

    def rd_all(self, note="every register"):
        for name in REG:
            self.rd(name, note=f"{note}: {name}")

    def eng(self, mode, busy=0, density=30):
        self.eng_busy = busy
        self.eng_mode = (mode, busy, density)
        self.sc.add(U_ENG, mode, busy, density,
                    note=f"engine side: mode {mode}, busy {busy}")

    def clear(self):
        self.wr("ERROR", ERR_ALL, note="clear the error bits")
        self.wr("IRQ_STATUS", IRQ_DONE, note="clear IRQ_STATUS.DONE")

    def program(self, seed, pat_count, shift_beats, mask):
        self.wr("SEED", seed)
        self.wr("PAT_COUNT", pat_count)
        self.wr("SHIFT_BEATS", shift_beats)
        self.wr("TILE_MASK0", mask & 0xFFFFFFFF)
        self.wr("TILE_MASK1", mask >> 32)

    # ------------------------------------------------------------ runs
    def arm(self, slots, skip=0):
        """Expect these slots from the START write after `skip` other START
        writes (refused ones); the bench takes them over at that START, so
        they may be armed while another run is being checked."""
        base = len(self.trace)
        for wpi, tile, kind, beat_j in slots:
            self.trace.append(wpi | (tile << 8) | (kind << 14)
                              | ((beat_j & 0xFFFF) << 16))
        if len(self.trace) > self.trace_words:
            sys.exit(f"trace of {len(self.trace)} slots exceeds "
                     f"{self.trace_words} words")
        self.sc.add(U_ARM, base, len(slots), skip,
                    note=f"expect {len(slots)} own slots from trace {base}")

    def run(self, seed, pat_count, shift_beats, mask, label="run",
            abort_rel=None, abort_data=CTRL_ABORT, during=None, figure=True,
            wait_end=True, probe=False):
        """A legal START from idle, checked slot by slot; with abort_rel,
        CTRL is written with abort_data so that it is accepted at
        E0 + abort_rel. Returns the slots."""
        prpg = self.prpg
        self.sc.add(U_PRINT, len(self.sc.cmds), note=label)
        self.program(seed, pat_count, shift_beats, mask)
        total = prpg.n_tiles * pat_count * (shift_beats + 1)
        issued, aborted, cycles = total, False, prpg.run_time(pat_count,
                                                              shift_beats)
        if abort_rel is not None:
            issued, aborted, cycles = prpg.abort_issued(pat_count, shift_beats,
                                                        abort_rel)
        slots, end_state = prpg.slots(self.regs.seed, pat_count, shift_beats,
                                      mask, issued)
        self.arm(slots)
        # Random engine strobes or eng_busy_i in the accept clock would refuse
        # the START: only WPI changes around it, the traffic resumes after.
        traffic = self.eng_mode
        if traffic[0] in (ENG_SINGLE, ENG_ANY) or traffic[1]:
            self.eng(ENG_WPI, 0, 0)
        if abort_rel is not None and abort_rel < SYNC_MIN:
            # Too early for a separate access: START, reads of ID, then the
            # abort in one burst, one request a clock from E0.
            self.sc.add(U_BQ, 1, REG["CTRL"], CTRL_START, 0, note=f"{label}: START")
            for _ in range(abort_rel - 1):
                self.sc.add(U_BQ, 0, REG["ID"], 0, ID_VALUE)
            self.sc.add(U_BQ, 1, REG["CTRL"], abort_data, 0,
                        note=f"{label}: CTRL = {abort_data} at E0 + {abort_rel}")
            self.sc.add(U_BGO, abort_rel + 1)
        elif probe:
            # START, then STATUS, RUN_CYCLES and LFSR at E0 + 1 to E0 + 3:
            # RUN_END and ABORTED cleared at E0, BUSY, RUN_CYCLES counting.
            self.sc.add(U_BQ, 1, REG["CTRL"], CTRL_START, 0, note=f"{label}: START")
            self.sc.add(U_BQ, 0, REG["STATUS"], 0, ST_BUSY,
                        note="STATUS at E0 + 1: BUSY only")
            self.sc.add(U_BQ, 0, REG["RUN_CYCLES"], 0, 1, note="RUN_CYCLES at E0 + 2")
            self.sc.add(U_BQ, 0, REG["LFSR"], 0, 0, note="LFSR 0 while busy")
            self.sc.add(U_BGO, 4)
        else:
            self.wr("CTRL", CTRL_START, note=f"{label}: START")
        if self.eng_mode != traffic:
            self.eng(*traffic)
        if during:
            during(self)
        mode, busy, density = self.eng_mode
        random_collision = (busy or (mode in (ENG_SINGLE, ENG_ANY)
                                     and density > 0))
        if abort_rel is not None and abort_rel >= SYNC_MIN:
            self.sc.add(U_SYNC, SYNC_RUN, abort_rel,
                        note=f"next access accepted at E0 + {abort_rel}")
            self.sc.add(U_WR, REG["CTRL"], abort_data, 0xF,
                        note=f"{label}: CTRL = {abort_data} (abort)")
            self.sc.add(U_ACCEPTCHK, note="accepted where intended")
        self.runs += 1
        if not wait_end:
            return slots, cycles, end_state
        self.sc.add(U_WAITEND, 4 * total + 1000, note="wait for the end edge")
        self.sc.add(U_RUNTIME, cycles, 1 if figure else 0,
                    1 if abort_rel is None else 0,
                    note=f"run time {cycles}")
        self.end_run(cycles, aborted, end_state, random_collision)
        self.expected_txt.append(
            f"{label}: seed=0x{seed:X} P={pat_count} L={shift_beats} "
            f"mask=0x{mask:X} slots={issued} run_cycles={cycles} "
            f"aborted={aborted} end G=0x{end_state:X}")
        return slots, cycles, end_state

    def end_run(self, cycles, aborted, end_state, random_collision=False):
        """Registers after a run. With random_collision the engine side
        drove random strobes during the run: ERROR.COLLISION is checked
        against the clocks the bench saw a strobe in at an issue edge."""
        regs = self.regs
        regs.status = ST_RUN_END | (ST_ABORTED if aborted else 0)
        regs.done = IRQ_DONE
        regs.lfsr = end_state
        regs.run_cycles = cycles
        self.rd("STATUS", note="STATUS after the run")
        self.rd("RUN_CYCLES", note="RUN_CYCLES after the run")
        self.rd("LFSR", note="LFSR holds G at the end")
        if random_collision:
            self.rd("IRQ_STATUS", mask=~IRQ_ERROR)
            self.rd("ERROR", mask=~ERR_COLLISION)
            self.sc.add(U_COLLCHK, note="COLLISION as the bench saw it")
            self.wr("ERROR", ERR_COLLISION, note="clear COLLISION")
        else:
            self.rd("IRQ_STATUS")
            self.rd("ERROR")

    def refused_start(self, data=CTRL_START, note="refused START", errors=None):
        """A START the model expects refused: error bits, nothing else
        (`errors` when the cause is one the register model cannot see, an
        engine strobe in the accept clock)."""
        if errors is None:
            errors = self.regs.start_errors(self.eng_busy)
        self.regs.error |= errors
        traffic = self.eng_mode
        if traffic[0] in (ENG_SINGLE, ENG_ANY):
            self.eng(ENG_WPI, traffic[1], 0)
        self.sc.add(U_WR, REG["CTRL"], data, 0xF, note=note)
        if self.eng_mode != traffic:
            self.eng(*traffic)
        self.sc.add(U_WAIT, 4, note="nothing runs")
        self.rd("STATUS")
        self.rd("ERROR")
        self.rd("LFSR")
        self.rd("RUN_CYCLES")

    def random_mask(self):
        mask = self.rng.getrandbits(self.prpg.n_tiles)
        return mask or 1

    def random_seed(self):
        return self.rng.getrandbits(self.prpg.prpg_w) or 1

    def write(self, out_dir):
        self.sc.write(out_dir)
        words = self.trace + [0] * (self.trace_words - len(self.trace))
        with open(os.path.join(out_dir, "trace.hex"), "w") as trace:
            trace.write("\n".join(f"{w:08x}" for w in words) + "\n")
        with open(os.path.join(out_dir, "expected.txt"), "w") as txt:
            txt.write("\n".join(self.expected_txt) + "\n")


# ------------------------------------------------------------ unit scenarios

def unit_lfsr(bench):
    """The sequence of every lane against the model for several seeds, the
    end state, a sequence continued through SEED = LFSR, and at W = 16 one
    full period (the LFSR back at SEED after 2^16 - 1 shift beats)."""
    prpg = bench.prpg
    width = prpg.prpg_w
    bench.eng(ENG_SINGLE, 0, 20)
    bench.clear()
    seeds = [1, (1 << width) - 1, bench.random_seed(), bench.random_seed()]
    for example_w, _, seed, _, _ in EXAMPLES:
        if example_w == width:
            seeds.insert(0, seed)
    for index, seed in enumerate(seeds):
        pat_count = 1 + bench.rng.randrange(4)
        beats = 1 + bench.rng.randrange(24)
        bench.run(seed, pat_count, beats, prpg.all_tiles,
                  label=f"seed 0x{seed:X}", figure=(index == 0))
    # Continue the sequence: SEED = LFSR after a run, then a second run.
    seed = bench.random_seed()
    _, _, end_state = bench.run(seed, 2, 7, prpg.all_tiles, label="first half")
    bench.wr("SEED", end_state, note="SEED = LFSR: continue the sequence")
    slots, _, _ = bench.run(end_state, 3, 5, prpg.all_tiles,
                            label="second half", figure=False)
    state = seed
    for _ in range(2 * 7):
        state = lfsr_step(state, width)
    if state != end_state:
        sys.exit("model: continued sequence broken")
    bench.sc.add(U_FIGURE, FIG_CONTINUE, 2 * 7 + 3 * 5, note="continued")
    if bench.case.get("period", 0):
        period = (1 << width) - 1
        # P x L = 2^16 - 1 = 257 x 255 shift beats.
        pat_count, beats = 257, 255
        if pat_count * beats != period:
            sys.exit("period run is not one period long")
        seed = bench.random_seed()
        bench.eng(ENG_QUIET)
        _, _, end_state = bench.run(seed, pat_count, beats, prpg.all_tiles,
                                    label="one full period")
        if end_state != seed:
            sys.exit("model: period run does not return to SEED")
        bench.sc.add(U_FIGURE, FIG_PERIOD, period, seed,
                     note="LFSR back at SEED after one period")


def unit_tam(bench):
    """Clock-by-clock TAM outputs for runs of many shapes: tile masks with
    inactive tiles (tile 0, the last tile, one tile only, all), L = 1,
    P = 1, long beats; forwarding of random engine traffic between runs."""
    prpg = bench.prpg
    n_tiles = prpg.n_tiles
    bench.clear()
    shapes = [
        (prpg.all_tiles, 1, 1),
        (prpg.all_tiles & ~1, 2, 3),
        (1 << (n_tiles - 1), 3, 2),
        (1, 1, 5),
        (bench.random_mask(), 2, prpg.reset_beats if prpg.reset_beats < 40 else 9),
        (bench.random_mask(), 4, 1 + bench.rng.randrange(12)),
        (bench.random_mask(), 1 + bench.rng.randrange(3), 1 + bench.rng.randrange(20)),
    ]
    budget = bench.trace_words
    for index, (mask, pat_count, beats) in enumerate(shapes):
        if len(bench.trace) + n_tiles * pat_count * (beats + 1) > budget:
            continue
        bench.eng([ENG_SINGLE, ENG_ANY, ENG_WPI][index % 3], 0, 25)
        bench.sc.add(U_WAIT, 30 + index, note="idle: forwarding")
        bench.run(bench.random_seed(), pat_count, beats, mask,
                  label=f"shape {index}: mask 0x{mask:X} P={pat_count} L={beats}",
                  figure=(index in (0, 4)))
    bench.eng(ENG_ANY, 0, 50)
    bench.sc.add(U_WAIT, 50, note="idle after the runs: forwarding")


def unit_fwd(bench):
    """Forwarding while idle, one clock later, bit for bit: long stretches
    of dense random engine traffic (several strobes a clock, every strobe
    kind), before any run, around the START (strobes in the accept clock
    refuse it, in the start-pulse clock and at the end edge they are
    forwarded), after a completed and an aborted run."""
    prpg = bench.prpg
    for mode, density in ((ENG_WPI, 50), (ENG_SINGLE, 40), (ENG_ANY, 10),
                          (ENG_ANY, 60), (ENG_ANY, 100)):
        bench.eng(mode, 0, density)
        bench.sc.add(U_WAIT, 200, note=f"forwarding, mode {mode} {density}%")
    bench.eng(ENG_QUIET)
    bench.clear()
    bench.program(bench.random_seed(), 1, 3, prpg.all_tiles)
    # A strobe in the accept clock refuses the START.
    for tile, kind, busy in ((0, WPC_SHIFT, 0), (prpg.n_tiles - 1, WPC_UPDATE, 0),
                             (prpg.n_tiles // 2, WPC_CAPTURE, 0), (0, 0, 1)):
        bench.sc.add(U_SYNC, SYNC_NEXT, note="time the next access")
        bench.sc.add(U_ENGPULSE, 0, tile, kind, busy,
                     note=f"engine strobe {kind} of tile {tile}, eng_busy_i {busy}, "
                          "in the accept clock")
        bench.sc.add(U_WR, REG["CTRL"], CTRL_START, 0xF, note="START: refused")
        bench.sc.add(U_ACCEPTCHK)
        bench.regs.error |= ERR_START_ENGINE
        bench.sc.add(U_WAIT, 4, note="nothing runs")
        for name in ("STATUS", "ERROR", "LFSR", "RUN_CYCLES"):
            bench.rd(name)
        bench.clear()
    # Strobes in the start-pulse clock (E0 + 1) are forwarded, no error;
    # eng_busy_i there too is no collision.
    seed = bench.random_seed()

    bench.program(seed, 2, 2, prpg.all_tiles)
    slots, end_state = prpg.slots(seed, 2, 2, prpg.all_tiles)
    total = len(slots)
    bench.arm(slots)
    bench.sc.add(U_SYNC, SYNC_NEXT)
    bench.sc.add(U_ENGPULSE, 1, 1, WPC_SHIFT | WPC_CAPTURE, 1,
                 note="strobes and eng_busy_i in the start-pulse clock")
    bench.sc.add(U_ENGPULSE, total + FIRST_ISSUE, 2, WPC_SHIFT, 0,
                 note="a strobe in the clock ending at the end edge")
    bench.sc.add(U_ENGPULSE, total + FIRST_ISSUE + 1, 3, WPC_UPDATE, 0,
                 note="and one after it")
    bench.sc.add(U_WR, REG["CTRL"], CTRL_START, 0xF, note="START")
    bench.sc.add(U_ACCEPTCHK)
    bench.sc.add(U_WAITEND, 4 * total + 100)
    bench.sc.add(U_RUNTIME, prpg.run_time(2, 2), 0, 1)
    bench.end_run(prpg.run_time(2, 2), False, end_state)
    # After a completed run and after an aborted one.
    bench.eng(ENG_ANY, 0, 30)
    bench.sc.add(U_WAIT, 100, note="forwarding after a completed run")
    bench.eng(ENG_QUIET)
    bench.clear()
    bench.run(bench.random_seed(), 3, 4, prpg.all_tiles, label="aborted run",
              abort_rel=FIRST_ISSUE + prpg.n_tiles + 3, figure=False)
    bench.eng(ENG_ANY, 0, 30)
    bench.sc.add(U_WAIT, 100, note="forwarding after an aborted run")


def unit_handover(bench):
    """Collisions: engine strobes and eng_busy_i while the PRPG owns the
    stage are dropped and reported, and the run goes on unchanged; the
    first and last issue edges; STATUS.ENG_BUSY live; START refused while
    the engine side is busy, with precedence over the configuration
    errors."""
    prpg = bench.prpg
    n_tiles = prpg.n_tiles
    bench.clear()
    bench.eng(ENG_QUIET, 1)
    bench.rd("STATUS", note="ENG_BUSY live")
    bench.wr("PAT_COUNT", 0)
    bench.refused_start(note="START while eng_busy_i: START_ENGINE only, "
                             "not ZERO_COUNT")
    bench.eng(ENG_QUIET, 0)
    bench.rd("STATUS", note="ENG_BUSY live")
    bench.clear()
    # Dense engine traffic through a whole run: every strobe dropped.
    bench.regs.error |= ERR_COLLISION

    def traffic(b):
        b.eng(ENG_ANY, 0, 40)

    bench.run(bench.random_seed(), 2, 5, bench.random_mask(),
              label="run under engine traffic", during=traffic)
    bench.eng(ENG_QUIET)
    bench.clear()
    # eng_busy_i alone during a run.
    bench.regs.error |= ERR_COLLISION

    def busy(b):
        b.eng(ENG_QUIET, 1)
        b.sc.add(U_WR, REG["CTRL"], CTRL_START, 0xF,
                 note="START while busy and eng_busy_i: START_BUSY only")
        b.regs.error |= ERR_START_BUSY

    bench.run(bench.random_seed(), 1, 3, prpg.all_tiles,
              label="run with eng_busy_i high", during=busy)
    bench.eng(ENG_QUIET, 0)
    bench.clear()
    # One strobe at the first issue edge (I0) and one at the last.
    for rel_name, rel_of in (("first issue edge", lambda t: FIRST_ISSUE),
                             ("last issue edge",
                              lambda t: FIRST_ISSUE + t - 1)):
        seed = bench.random_seed()
        bench.program(seed, 1, 2, prpg.all_tiles)
        slots, end_state = prpg.slots(seed, 1, 2, prpg.all_tiles)
        bench.arm(slots)
        bench.sc.add(U_SYNC, SYNC_NEXT)
        bench.sc.add(U_ENGPULSE, rel_of(len(slots)), n_tiles - 1, WPC_SHIFT, 0,
                     note=f"engine strobe in the clock ending at the {rel_name}")
        bench.sc.add(U_WR, REG["CTRL"], CTRL_START, 0xF, note="START")
        bench.sc.add(U_ACCEPTCHK)
        bench.sc.add(U_WAITEND, 4 * len(slots) + 100)
        bench.sc.add(U_RUNTIME, prpg.run_time(1, 2), 0, 1)
        bench.regs.error |= ERR_COLLISION
        bench.end_run(prpg.run_time(1, 2), False, end_state)
        bench.clear()
    # A collision and a write-one-to-clear of ERROR in the same clock: the
    # event wins.
    seed = bench.random_seed()
    bench.program(seed, 2, 3, prpg.all_tiles)
    slots, end_state = prpg.slots(seed, 2, 3, prpg.all_tiles)
    bench.arm(slots)
    bench.sc.add(U_WR, REG["CTRL"], CTRL_START, 0xF, note="START")
    bench.sc.add(U_SYNC, SYNC_RUN, FIRST_ISSUE + 5)
    bench.sc.add(U_ENGPULSE, 0, 0, WPC_CAPTURE, 0,
                 note="engine strobe in the clock of the ERROR write")
    bench.sc.add(U_WR, REG["ERROR"], ERR_ALL, 0xF, note="W1C in the same clock")
    bench.sc.add(U_ACCEPTCHK)
    bench.sc.add(U_WAITEND, 4 * len(slots) + 100)
    bench.regs.error = ERR_COLLISION
    bench.end_run(prpg.run_time(2, 3), False, end_state)
    bench.clear()
    bench.rd("ERROR", note="cleared")


def unit_regs(bench):
    """Every bad input of the register map: reset values, unmapped offsets
    (read and write ERR), read-only writes ignored, byte enables, field
    widths, zero seed (also merged by byte enables, also while busy), START
    with every configuration error and their combinations, START while
    busy (also in the start-pulse clock, also with a bad configuration),
    START with ABORT, BUSY and RUN_CYCLES during a run, LFSR reads 0 while
    busy, the interrupt and its enables, a new DONE against its W1C."""
    prpg = bench.prpg
    width_mask = (1 << prpg.prpg_w) - 1
    bench.eng(ENG_SINGLE, 0, 20)
    bench.rd_all(note="reset value")
    mapped = set(REG.values())
    for offset in range(0, 256, 4):
        if offset not in mapped:
            bench.sc.add(U_RDERR, offset, note=f"unmapped 0x{offset:02X}: read ERR")
            bench.sc.add(U_WRERR, offset, 0xFFFFFFFF,
                         note=f"unmapped 0x{offset:02X}: write ERR")
    bench.sc.add(U_RD, 0x03, ID_VALUE, 0xFFFFFFFF, note="address bits 1:0 ignored")
    bench.sc.add(U_RD, REG["CONFIG"] | 2, prpg.config_word, 0xFFFFFFFF)
    bench.rd_all(note="after the ERRs")
    for name in ("ID", "CONFIG", "STATUS", "GEN_CONFIG", "LFSR", "RUN_CYCLES"):
        bench.sc.add(U_WR, REG[name], 0xFFFFFFFF, 0xF,
                     note=f"read-only {name}: write acknowledged, ignored")
    bench.rd_all(note="after the read-only writes")
    bench.rd("CTRL", note="CTRL reads 0")
    # From here on only WPI moves on the engine side, so that no START is
    # refused and no run collides by chance.
    bench.eng(ENG_WPI, 0, 0)
    # Field widths.
    bench.wr("SEED", 0xFFFFFFFF)
    bench.rd("SEED", note="upper bits read 0")
    bench.wr("PAT_COUNT", 0xFFFFFFFF)
    bench.wr("SHIFT_BEATS", 0xFFFFFFFF)
    bench.wr("TILE_MASK0", 0xFFFFFFFF)
    bench.wr("TILE_MASK1", 0xFFFFFFFF)
    bench.wr("IRQ_EN", 0xFFFFFFFC)
    for name in ("PAT_COUNT", "SHIFT_BEATS", "TILE_MASK0", "TILE_MASK1", "IRQ_EN"):
        bench.rd(name, note=f"{name} width")
    # Byte enables.
    bench.wr("PAT_COUNT", 0x1234, 0xF)
    bench.wr("PAT_COUNT", 0xABCD, 0x2)
    bench.rd("PAT_COUNT", note="only byte 1 written")
    bench.wr("TILE_MASK0", 0x00000000, 0xF)
    bench.wr("TILE_MASK0", 0xA5A5A5A5, 0x5)
    bench.rd("TILE_MASK0")
    bench.wr("SHIFT_BEATS", 0x0F0F, 0x1)
    bench.rd("SHIFT_BEATS")
    # Zero seed: refused, SEED keeps its value; also as a merged value.
    bench.wr("SEED", 0x00000100)
    bench.wr("SEED", 0, note="zero seed")
    bench.rd("SEED", note="SEED kept")
    bench.rd("ERROR", note="ZERO_SEED")
    bench.wr("SEED", 0x0, sel=0x1, note="byte 0 zero: merged value 0x100, kept")
    bench.rd("SEED")
    bench.wr("SEED", 0x0, sel=0x2, note="byte 1 zero: merged value 0, refused")
    bench.rd("SEED")
    bench.wr("SEED", 1 << prpg.prpg_w if prpg.prpg_w < 32 else 0,
             note="only bits above PRPG_W set: zero in [PRPG_W-1:0], refused")
    bench.rd("SEED")
    bench.rd("ERROR")
    bench.rd("IRQ_STATUS", note="IRQ_STATUS.ERROR is the OR of ERROR")
    bench.sc.add(U_WR, REG["ERROR"], ERR_ZERO_SEED, 0xE, note="W1C without byte 0: nothing")
    bench.rd("ERROR")
    bench.sc.add(U_WR, REG["IRQ_STATUS"], IRQ_ERROR, 0xF,
                 note="IRQ_STATUS.ERROR is read-only")
    bench.rd("IRQ_STATUS")
    bench.wr("ERROR", ERR_ZERO_SEED, note="W1C")
    bench.rd("ERROR")
    bench.rd("IRQ_STATUS")
    # The interrupt: ERROR cause.
    bench.wr("IRQ_EN", IRQ_ERROR)
    bench.sc.add(U_IRQ, 0)
    bench.wr("SEED", 0, note="zero seed raises ERROR")
    bench.sc.add(U_IRQ, 1, note="irq_o on ERROR & IRQ_EN.ERROR")
    bench.wr("IRQ_EN", IRQ_DONE)
    bench.sc.add(U_IRQ, 0, note="masked")
    bench.clear()
    bench.wr("IRQ_EN", 0)
    # START with each configuration error and with all of them.
    seed = bench.random_seed()
    bench.wr("SEED", seed)
    for mask, count, beats in ((0, 1, 1), (prpg.all_tiles, 0, 1),
                               (prpg.all_tiles, 1, 0), (0, 0, 0), (0, 2, 0)):
        bench.wr("TILE_MASK0", mask & 0xFFFFFFFF)
        bench.wr("TILE_MASK1", mask >> 32)
        bench.wr("PAT_COUNT", count)
        bench.wr("SHIFT_BEATS", beats)
        bench.refused_start(note=f"START mask 0x{mask:X} P={count} L={beats}")
        bench.rd("IRQ_STATUS")
        bench.clear()
    # Fields cut to their width: PAT_COUNT 0x10000 and SHIFT_BEATS 0x1000
    # are zero.
    bench.wr("TILE_MASK0", prpg.all_tiles & 0xFFFFFFFF)
    bench.wr("TILE_MASK1", prpg.all_tiles >> 32)
    bench.wr("PAT_COUNT", 0x10000)
    bench.wr("SHIFT_BEATS", 0x1000)
    bench.refused_start(note="START with PAT_COUNT 0x10000 and SHIFT_BEATS 0x1000")
    bench.clear()
    if prpg.n_tiles < 64:
        # A mask with only bits at or above N_TILES is empty.
        bench.wr("TILE_MASK0", 0)
        bench.wr("TILE_MASK1", 0)
        bench.sc.add(U_WR, REG["TILE_MASK1"], 0xFFFFFFFF, 0xF,
                     note="mask bits above N_TILES only")
        if prpg.n_tiles < 32:
            bench.sc.add(U_WR, REG["TILE_MASK0"], 0xFFFFFFFF & ~prpg.all_tiles, 0xF)
        bench.wr("PAT_COUNT", 1)
        bench.wr("SHIFT_BEATS", 1)
        bench.refused_start(note="START with no tile below N_TILES")
        bench.clear()
    # The interrupt on DONE, and CTRL with START and ABORT while idle.
    bench.wr("IRQ_EN", IRQ_DONE)
    bench.sc.add(U_WR, REG["CTRL"], CTRL_START | CTRL_ABORT, 0xF,
                 note="START with ABORT while idle: nothing")
    bench.sc.add(U_WR, REG["CTRL"], CTRL_ABORT, 0xF, note="ABORT while idle: nothing")
    bench.sc.add(U_WR, REG["CTRL"], CTRL_START, 0xE,
                 note="START without byte 0 enabled: nothing")
    bench.sc.add(U_WAIT, 5)
    bench.rd("STATUS")
    bench.rd("ERROR")
    bench.rd("IRQ_STATUS")
    bench.sc.add(U_IRQ, 0)
    mask = bench.random_mask()
    seed = bench.random_seed()
    pat_count, beats = 2, 7
    bench.program(seed, pat_count, beats, mask)
    slots, end_state = prpg.slots(seed, pat_count, beats, mask)
    total = len(slots)
    bench.arm(slots)
    # START, then START again and STATUS, LFSR, RUN_CYCLES in the clocks
    # after: the second START is in the start-pulse clock.
    bench.sc.add(U_BQ, 1, REG["CTRL"], CTRL_START, 0, note="START at E0")
    bench.sc.add(U_BQ, 1, REG["CTRL"], CTRL_START, 0,
                 note="START at E0 + 1: START_BUSY")
    bench.sc.add(U_BQ, 0, REG["STATUS"], 0, ST_BUSY, note="BUSY at E0 + 2")
    bench.sc.add(U_BQ, 0, REG["LFSR"], 0, 0, note="LFSR reads 0 while busy")
    bench.sc.add(U_BQ, 0, REG["RUN_CYCLES"], 0, 3, note="RUN_CYCLES at E0 + 4 = 3")
    bench.sc.add(U_BGO, 5)
    bench.regs.error |= ERR_START_BUSY
    # While busy: a bad configuration START is START_BUSY only, a zero
    # seed is refused, configuration writes take effect at the next START.
    bench.wr("PAT_COUNT", 0, note="PAT_COUNT 0 while busy (next START)")
    bench.sc.add(U_WR, REG["CTRL"], CTRL_START, 0xF, note="START while busy")
    bench.wr("SEED", 0, note="zero seed while busy: refused")
    bench.rd("SEED")
    bench.rd("ERROR", note="START_BUSY and ZERO_SEED only")
    bench.rd("STATUS", ST_BUSY, note="BUSY")
    bench.rd("LFSR", 0, note="LFSR reads 0 while busy")
    bench.sc.add(U_SYNC, SYNC_RUN, total + FIRST_ISSUE)
    bench.sc.add(U_RD, REG["STATUS"], ST_BUSY, 0xFFFFFFFF, note="BUSY at the end edge")
    bench.sc.add(U_ACCEPTCHK)
    bench.sc.add(U_RD, REG["STATUS"], ST_RUN_END, 0xFFFFFFFF, note="idle after it")
    bench.sc.add(U_WAITEND, 100)
    bench.sc.add(U_RUNTIME, prpg.run_time(pat_count, beats), 0, 1)
    bench.sc.add(U_IRQ, 1, note="DONE interrupt")
    bench.end_run(prpg.run_time(pat_count, beats), False, end_state)
    bench.rd("PAT_COUNT", note="the write while busy kept")
    bench.clear()
    bench.sc.add(U_IRQ, 0, note="DONE cleared")
    bench.wr("SEED", bench.random_seed())
    bench.refused_start(note="START with the PAT_COUNT 0 written while busy")
    bench.clear()
    # A DONE set in the clock of its write-one-to-clear: DONE wins.
    seed = bench.random_seed()
    bench.program(seed, 1, 1, prpg.all_tiles)
    slots, end_state = prpg.slots(seed, 1, 1, prpg.all_tiles)
    bench.arm(slots)
    bench.sc.add(U_WR, REG["CTRL"], CTRL_START, 0xF, note="START")
    bench.sc.add(U_SYNC, SYNC_RUN, len(slots) + FIRST_ISSUE)
    bench.sc.add(U_WR, REG["IRQ_STATUS"], IRQ_DONE, 0xF,
                 note="W1C of DONE accepted at the end edge")
    bench.sc.add(U_ACCEPTCHK)
    bench.sc.add(U_WAITEND, 100)
    bench.end_run(prpg.run_time(1, 1), False, end_state)
    bench.sc.add(U_IRQ, 1, note="DONE won over its W1C")
    bench.clear()
    # Configuration writes accepted from E0 + 1 on (the latch edge) leave
    # the running run alone and take effect at the next START.
    seed = bench.random_seed()
    mask = bench.random_mask()
    bench.program(seed, 2, 3, mask)
    slots, end_state = prpg.slots(seed, 2, 3, mask)
    bench.arm(slots)
    new_seed, new_mask = bench.random_seed(), bench.random_mask()
    bench.sc.add(U_BQ, 1, REG["CTRL"], CTRL_START, 0, note="START at E0")
    bench.sc.add(U_BQ, 1, REG["SEED"], new_seed, 0, note="SEED at E0 + 1")
    bench.sc.add(U_BQ, 1, REG["TILE_MASK0"], new_mask & 0xFFFFFFFF, 0,
                 note="TILE_MASK0 at E0 + 2")
    bench.sc.add(U_BQ, 1, REG["SHIFT_BEATS"], 5, 0, note="SHIFT_BEATS at E0 + 3")
    bench.sc.add(U_BQ, 1, REG["PAT_COUNT"], 1, 0, note="PAT_COUNT at E0 + 4")
    bench.sc.add(U_BGO, 5)
    for name, value in (("SEED", new_seed), ("TILE_MASK0", new_mask & 0xFFFFFFFF),
                        ("SHIFT_BEATS", 5), ("PAT_COUNT", 1)):
        bench.regs.write(name, value)
    bench.sc.add(U_WAITEND, 4 * len(slots) + 100)
    bench.sc.add(U_RUNTIME, prpg.run_time(2, 3), 0, 1)
    bench.end_run(prpg.run_time(2, 3), False, end_state)
    for name in ("SEED", "TILE_MASK0", "SHIFT_BEATS", "PAT_COUNT"):
        bench.rd(name, note="written during the run")
    regs = bench.regs
    bench.run(regs.seed, regs.pat_count, regs.shift_beats, regs.mask,
              label="the next START takes the values written during the run",
              figure=False)
    bench.clear()
    # START with ABORT while running: an abort.
    bench.run(bench.random_seed(), 2, 4, prpg.all_tiles,
              label="CTRL = START | ABORT while running: abort",
              abort_rel=FIRST_ISSUE + 7, abort_data=CTRL_START | CTRL_ABORT,
              figure=False)
    bench.clear()
    bench.wr("IRQ_EN", 0)
    bench.sc.add(U_IRQ, 0)
    bench.rd_all(note="final")


def unit_abort(bench):
    """Aborts at every kind of point: the first issue edge, inside the first
    beat, at beat and pattern boundaries, in the capture beat, at the last
    issue edge, in the end clock (ignored), after the end (idle); each run's
    strobes cut exactly, RUN_CYCLES, STATUS, LFSR, DONE; the next run is
    correct."""
    prpg = bench.prpg
    n_tiles = prpg.n_tiles
    bench.eng(ENG_SINGLE, 0, 15)
    bench.clear()
    bench.wr("IRQ_EN", IRQ_DONE)
    pat_count, beats = 3, 3
    total = n_tiles * pat_count * (beats + 1)
    points = [1, 2, 3, n_tiles // 2 + 1, n_tiles + 1, n_tiles + 2,
              n_tiles * beats + 1, n_tiles * beats + 3,
              n_tiles * (beats + 1) + 1, n_tiles * (beats + 1) * 2 + 5,
              total - 1, total, total + 1, total + 2]
    for rel in points:
        bench.run(bench.random_seed(), pat_count, beats, bench.random_mask(),
                  label=f"abort accepted at E0 + {rel}", abort_rel=rel,
                  figure=False)
        bench.sc.add(U_IRQ, 1)
        bench.clear()
        bench.run(bench.random_seed(), 1, 2, prpg.all_tiles,
                  label="the run after it", figure=False, probe=True)
        bench.clear()
    bench.sc.add(U_WR, REG["CTRL"], CTRL_ABORT, 0xF, note="ABORT while idle")
    bench.sc.add(U_WAIT, 4)
    bench.rd("STATUS", note="nothing changed")
    bench.rd("IRQ_STATUS")


def unit_reset(bench):
    """rst_n asserted asynchronously in the middle of a shift beat (and of
    a capture beat, at the first slot, in the start-pulse clock, while
    idle): no strobe and WPI 0 from the assertion on, nothing forwarded in
    reset, every register at its reset value after it, forwarding again
    after the synchronised release, the next run correct."""
    prpg = bench.prpg
    n_tiles = prpg.n_tiles
    bench.eng(ENG_ANY, 0, 30)
    bench.clear()
    pat_count, beats = 2, 4
    # rst_n falls 3 ns after edge E0 + rel: in the middle of a shift beat,
    # with slot 1's strobe high, at the last slot of a beat, in the capture
    # beat.
    points = [FIRST_ISSUE + n_tiles + n_tiles // 2,
              FIRST_ISSUE + 1,
              FIRST_ISSUE + 3 * n_tiles - 1,
              FIRST_ISSUE + beats * n_tiles + 1]
    for index, rel in enumerate(points):
        seed = bench.random_seed()
        mask = bench.random_mask()
        bench.wr("IRQ_EN", 3)
        bench.program(seed, pat_count, beats, mask)
        slots, _ = prpg.slots(seed, pat_count, beats, mask)
        bench.arm(slots)
        bench.eng(ENG_WPI, 0, 0)
        bench.sc.add(U_WR, REG["CTRL"], CTRL_START, 0xF,
                     note=f"START, reset after E0 + {rel}")
        bench.eng(ENG_ANY, 0, 30)
        bench.sc.add(U_RESET, rel, 3 + index % 3,
                     note="rst_n low in the middle of the clock")
        bench.regs.reset()
        bench.rd_all(note="after reset")
        bench.sc.add(U_IRQ, 0)
        bench.run(bench.random_seed(), 1, 3, bench.random_mask(),
                  label="the run after the reset", figure=False)
        bench.clear()
    bench.sc.add(U_RESET, 0xFFFFFFFF, 2, note="reset while idle")
    bench.regs.reset()
    bench.rd_all(note="after reset while idle")
    bench.run(bench.random_seed(), 2, 2, prpg.all_tiles, label="last run")


def unit_limits(bench):
    """The counters at their limits: SHIFT_BEATS 4095 and PAT_COUNT 65535,
    every slot against the model, RUN_CYCLES and LFSR at the end."""
    prpg = bench.prpg
    bench.eng(ENG_SINGLE, 0, 5)
    bench.clear()
    bench.run(bench.random_seed(), 2, 0xFFF, bench.random_mask(),
              label="SHIFT_BEATS 4095")
    bench.clear()
    bench.run(bench.random_seed(), 0xFFFF, 1, prpg.all_tiles,
              label="PAT_COUNT 65535")


def unit_edges(bench):
    """The protocol's edges: a START at a run's end edge (refused) and one
    in the next clock (a run back to back), after a completed and after an
    aborted run, RUN_END and ABORTED cleared at the new START; irq_o at its
    exact edge for DONE and for an error; write-one-to-clear of one error
    bit of several; byte enables of IRQ_EN, IRQ_STATUS, SEED (none at all
    too), SHIFT_BEATS and both TILE_MASK words; CTRL with START and junk in
    the other bits; requests with CYC and no STB or STB and no CYC (no
    effect, no termination); START refused by an engine strobe with a bad
    configuration as well (START_ENGINE only); rst_n in the START's accept
    clock, after the latch edge, after the first issue edge and in the
    clock of an abort pulse."""
    prpg = bench.prpg
    n_tiles = prpg.n_tiles
    width_mask = (1 << prpg.prpg_w) - 1
    regs = bench.regs
    bench.eng(ENG_WPI, 0, 0)
    bench.clear()

    # A START at the end edge is refused, one in the clock after it starts
    # the next run: after a completed run, then after an aborted one.
    for kind in ("completed", "aborted"):
        label = ("back to back after a completed run" if kind == "completed"
                 else "back to back after an aborted run")
        bench.sc.add(U_PRINT, len(bench.sc.cmds), note=label)
        seed, mask = bench.random_seed(), bench.random_mask()
        pat_count, beats = 2, 3
        bench.program(seed, pat_count, beats, mask)
        issued = None
        if kind == "aborted":
            abort_rel = FIRST_ISSUE + 2 * n_tiles + 3
            issued, aborted, _ = prpg.abort_issued(pat_count, beats, abort_rel)
            if not aborted:
                sys.exit("model: the abort point is outside the run")
        slots, _ = prpg.slots(seed, pat_count, beats, mask, issued)
        bench.arm(slots)
        bench.wr("CTRL", CTRL_START, note=f"{label}: first run's START")
        next_seed, next_mask = bench.random_seed(), bench.random_mask()
        bench.program(next_seed, 1, 2, next_mask)
        next_slots, next_end = prpg.slots(next_seed, 1, 2, next_mask)
        bench.arm(next_slots, skip=1)
        if kind == "completed":
            bench.sc.add(U_SYNC, SYNC_RUN, FIRST_ISSUE + len(slots),
                         note="next access accepted at the end edge")
        else:
            bench.sc.add(U_SYNC, SYNC_RUN, abort_rel,
                         note=f"next access accepted at E0 + {abort_rel}")
            bench.sc.add(U_BQ, 1, REG["CTRL"], CTRL_ABORT, 0,
                         note="ABORT: the end edge is the clock after it")
        bench.sc.add(U_BQ, 1, REG["CTRL"], CTRL_START, 0,
                     note="START at the end edge: START_BUSY")
        bench.sc.add(U_BQ, 1, REG["CTRL"], CTRL_START, 0,
                     note="START in the clock after it: the next run's E0")
        bench.sc.add(U_BQ, 0, REG["STATUS"], 0, ST_BUSY,
                     note="STATUS at E0 + 1: RUN_END and ABORTED cleared")
        bench.sc.add(U_BQ, 0, REG["RUN_CYCLES"], 0, 1, note="RUN_CYCLES at E0 + 2")
        bench.sc.add(U_BQ, 0, REG["LFSR"], 0, 0, note="LFSR 0 while busy")
        bench.sc.add(U_BQ, 0, REG["IRQ_STATUS"], 0, IRQ_DONE | IRQ_ERROR,
                     note="DONE of the first run kept, ERROR from START_BUSY")
        bench.sc.add(U_BQ, 0, REG["ERROR"], 0, ERR_START_BUSY)
        bench.sc.add(U_BGO, 8 if kind == "aborted" else 7)
        regs.error |= ERR_START_BUSY
        bench.sc.add(U_WAITEND, 4 * len(next_slots) + 100)
        bench.sc.add(U_RUNTIME, prpg.run_time(1, 2), 1 if kind == "completed" else 0, 1,
                     note="the second run's time")
        bench.end_run(prpg.run_time(1, 2), False, next_end)
        bench.expected_txt.append(
            f"{label}: first run slots={len(slots)}, second run seed=0x{next_seed:X} "
            f"mask=0x{next_mask:X} end G=0x{next_end:X}")
        bench.clear()

    # irq_o at its exact edge: DONE at the end edge, ERROR at the issue
    # edge whose clock had an engine strobe (COLLISION).
    bench.wr("IRQ_EN", IRQ_DONE)
    seed = bench.random_seed()
    bench.program(seed, 1, 2, prpg.all_tiles)
    slots, end_state = prpg.slots(seed, 1, 2, prpg.all_tiles)
    bench.arm(slots)
    bench.wr("CTRL", CTRL_START, note="START: irq_o on DONE")
    bench.sc.add(U_IRQAT, FIRST_ISSUE + len(slots), 0, 1,
                 note="irq_o rises after the end edge")
    bench.sc.add(U_WAITEND, 4 * len(slots) + 100)
    bench.sc.add(U_RUNTIME, prpg.run_time(1, 2), 0, 1)
    bench.end_run(prpg.run_time(1, 2), False, end_state)
    # IRQ_STATUS.DONE is cleared only by a write with byte 0 enabled.
    bench.wr("IRQ_STATUS", IRQ_DONE, sel=0xE, note="W1C of DONE without byte 0")
    bench.rd("IRQ_STATUS", note="DONE kept")
    bench.sc.add(U_IRQ, 1)
    bench.wr("IRQ_STATUS", IRQ_DONE, sel=0x1, note="W1C of DONE with byte 0 only")
    bench.rd("IRQ_STATUS", note="DONE cleared")
    bench.sc.add(U_IRQ, 0)
    bench.wr("IRQ_EN", IRQ_ERROR)
    seed = bench.random_seed()
    bench.program(seed, 1, 2, prpg.all_tiles)
    slots, end_state = prpg.slots(seed, 1, 2, prpg.all_tiles)
    bench.arm(slots)
    bench.sc.add(U_SYNC, SYNC_NEXT)
    bench.sc.add(U_ENGPULSE, FIRST_ISSUE + 5, n_tiles - 1, WPC_SHIFT, 0,
                 note="engine strobe in the clock ending at issue edge I0 + 5")
    bench.wr("CTRL", CTRL_START, note="START: irq_o on ERROR")
    bench.sc.add(U_ACCEPTCHK)
    bench.sc.add(U_IRQAT, FIRST_ISSUE + 5, 0, 1,
                 note="irq_o rises after the colliding issue edge")
    bench.sc.add(U_WAITEND, 4 * len(slots) + 100)
    bench.sc.add(U_RUNTIME, prpg.run_time(1, 2), 0, 1)
    regs.error |= ERR_COLLISION
    bench.end_run(prpg.run_time(1, 2), False, end_state)
    bench.clear()
    bench.wr("IRQ_EN", 0)

    # Write-one-to-clear of one error bit of two; of a bit not set with the
    # bits above the field.
    bench.wr("TILE_MASK0", 0)
    bench.wr("TILE_MASK1", 0)
    bench.wr("PAT_COUNT", 1)
    bench.wr("SHIFT_BEATS", 1)
    bench.refused_start(note="START with an empty mask: EMPTY_MASK")
    bench.wr("SEED", 0, note="zero seed: ZERO_SEED")
    bench.rd("ERROR", note="EMPTY_MASK and ZERO_SEED")
    bench.wr("ERROR", ERR_EMPTY_MASK, note="W1C of EMPTY_MASK only")
    bench.rd("ERROR", note="ZERO_SEED kept")
    bench.wr("ERROR", 0xFFFFFF00 | ERR_START_BUSY,
             note="W1C of a bit not set and of the bits above the field")
    bench.rd("ERROR", note="ZERO_SEED kept")
    bench.rd("IRQ_STATUS")
    # Requests without CYC or without STB: no effect, no termination; a
    # START among them would run (the configuration is legal).
    bench.program(bench.random_seed(), 1, 1, prpg.all_tiles)
    for bits, name, data, what in (
            (RAW_WE | RAW_CYC, "ERROR", ERR_ALL, "W1C of every error, CYC without STB"),
            (RAW_WE | RAW_STB, "ERROR", ERR_ALL, "W1C of every error, STB without CYC"),
            (RAW_WE | RAW_STB, "SEED", 0x5A5A5A5A, "SEED, STB without CYC"),
            (RAW_WE | RAW_CYC, "PAT_COUNT", 0x77, "PAT_COUNT, CYC without STB"),
            (RAW_WE | RAW_STB, "CTRL", CTRL_START, "START, STB without CYC"),
            (RAW_WE | RAW_CYC, "CTRL", CTRL_START, "START, CYC without STB")):
        bench.sc.add(U_RAWBUS, bits, REG[name], data, 0xF, note=what)
    bench.sc.add(U_RAWBUS, RAW_STB, 0x2C, 0, 0xF, note="unmapped read, STB without CYC: no ERR")
    bench.sc.add(U_RAWBUS, RAW_CYC, 0x2C, 0, 0xF, note="unmapped read, CYC without STB: no ERR")
    bench.sc.add(U_WAIT, 4)
    for name in ("STATUS", "ERROR", "SEED", "PAT_COUNT", "RUN_CYCLES"):
        bench.rd(name, note=f"{name} unchanged by the requests not accepted")
    bench.clear()

    # Byte enables.
    bench.wr("IRQ_EN", IRQ_DONE | IRQ_ERROR, sel=0xE, note="IRQ_EN without byte 0")
    bench.rd("IRQ_EN", note="unchanged")
    bench.wr("IRQ_EN", 0xFFFFFF00 | IRQ_DONE | IRQ_ERROR, sel=0x1)
    bench.rd("IRQ_EN")
    bench.wr("IRQ_EN", 0)
    seed = 0x12345678 & width_mask
    bench.wr("SEED", seed)
    bench.wr("SEED", 0, sel=0x0, note="no byte enabled: merged value is SEED, kept, no error")
    bench.rd("SEED")
    bench.wr("SEED", 0xA5000000, sel=0x8, note="byte 3 only (above PRPG_W below 32)")
    bench.rd("SEED")
    bench.wr("SEED", 0x00C30000, sel=0x4, note="byte 2 only")
    bench.rd("SEED")
    bench.wr("SEED", 0x0000E700, sel=0x2, note="byte 1 only")
    bench.rd("SEED")
    bench.rd("ERROR", note="no ZERO_SEED")
    bench.wr("PAT_COUNT", 0x0102)
    bench.wr("PAT_COUNT", 0xFFFF, sel=0x0, note="no byte enabled")
    bench.rd("PAT_COUNT", note="unchanged")
    bench.wr("SHIFT_BEATS", 0x0012)
    bench.wr("SHIFT_BEATS", 0xFA00, sel=0x2, note="byte 1: bits 11:8, bits 15:12 dropped")
    bench.rd("SHIFT_BEATS")
    bench.wr("TILE_MASK0", 0)
    bench.wr("TILE_MASK1", 0)
    bench.wr("TILE_MASK1", 0xFFFFFFFF, sel=0x1, note="TILE_MASK1 byte 0: tiles 32 to 39")
    bench.rd("TILE_MASK1")
    bench.wr("TILE_MASK1", 0xFFFFFFFF, sel=0x2, note="TILE_MASK1 byte 1: tiles 40 to 47")
    bench.rd("TILE_MASK1")
    bench.wr("TILE_MASK0", 0xFF000000, sel=0x8, note="TILE_MASK0 byte 3: tiles 24 to 31")
    bench.rd("TILE_MASK0")
    bench.rd("TILE_MASK1", note="TILE_MASK1 kept by a TILE_MASK0 write")
    # CTRL with START and every bit but ABORT: a START.
    seed, mask = bench.random_seed(), bench.random_mask()
    bench.program(seed, 2, 2, mask)
    slots, end_state = prpg.slots(seed, 2, 2, mask)
    bench.arm(slots)
    bench.sc.add(U_WR, REG["CTRL"], 0xFFFFFFFF & ~CTRL_ABORT, 0xF,
                 note="CTRL = START with the bits above ABORT set")
    bench.sc.add(U_WAITEND, 4 * len(slots) + 100)
    bench.sc.add(U_RUNTIME, prpg.run_time(2, 2), 0, 1)
    bench.end_run(prpg.run_time(2, 2), False, end_state)
    bench.clear()

    # START refused by an engine strobe in its accept clock while the
    # configuration is bad too: START_ENGINE only.
    bench.wr("PAT_COUNT", 0)
    bench.sc.add(U_SYNC, SYNC_NEXT)
    bench.sc.add(U_ENGPULSE, 0, n_tiles - 1, WPC_CAPTURE, 0,
                 note="engine capture strobe in the accept clock")
    bench.sc.add(U_WR, REG["CTRL"], CTRL_START, 0xF,
                 note="START with PAT_COUNT 0: START_ENGINE only")
    bench.sc.add(U_ACCEPTCHK)
    regs.error |= ERR_START_ENGINE
    bench.sc.add(U_WAIT, 4, note="nothing runs")
    for name in ("STATUS", "ERROR", "LFSR", "RUN_CYCLES"):
        bench.rd(name)
    bench.clear()

    # rst_n falling 3 ns after the START's accept edge (the start-pulse
    # clock: the write's ACK is lost in the reset), after the latch edge and
    # after the first issue edge; engine traffic afterwards, an error and
    # IRQ_EN set so that irq_o is high before the reset.
    for rel in (0, 1, FIRST_ISSUE):
        label = f"rst_n 3 ns after E0 + {rel}"
        bench.sc.add(U_PRINT, len(bench.sc.cmds), note=label)
        seed, mask = bench.random_seed(), bench.random_mask()
        bench.program(seed, 2, 3, mask)
        slots, _ = prpg.slots(seed, 2, 3, mask)
        bench.arm(slots)
        bench.wr("IRQ_EN", IRQ_DONE | IRQ_ERROR)
        bench.wr("SEED", 0, note="zero seed: irq_o high")
        bench.sc.add(U_IRQ, 1)
        bench.sc.add(U_SYNC, SYNC_NEXT)
        bench.sc.add(U_RESETAT, rel, 2 + rel % 2, note=label)
        if rel == 0:
            bench.sc.add(U_WRLOST, REG["CTRL"], CTRL_START,
                         note="START: its ACK is lost in the reset")
        else:
            bench.sc.add(U_WR, REG["CTRL"], CTRL_START, 0xF, note="START")
            bench.eng(ENG_ANY, 0, 30)
        bench.sc.add(U_WAIT, 12, note="reset and its release")
        regs.reset()
        bench.eng(ENG_WPI, 0, 0)
        bench.rd_all(note=f"after {label}")
        bench.sc.add(U_IRQ, 0)
        bench.run(bench.random_seed(), 1, 3, bench.random_mask(),
                  label=f"the run after {label}", figure=False)
        bench.clear()

    # rst_n 3 ns after an ABORT's accept edge, in the clock of the abort
    # pulse: the reset wins (the write's ACK is lost), nothing is recorded.
    label = "rst_n in the abort pulse clock"
    bench.sc.add(U_PRINT, len(bench.sc.cmds), note=label)
    seed, mask = bench.random_seed(), bench.random_mask()
    bench.program(seed, 2, 3, mask)
    slots, _ = prpg.slots(seed, 2, 3, mask)
    bench.arm(slots)
    bench.wr("IRQ_EN", IRQ_DONE | IRQ_ERROR)
    bench.wr("CTRL", CTRL_START, note=f"{label}: START")
    bench.sc.add(U_SYNC, SYNC_RUN, FIRST_ISSUE + n_tiles + 2)
    bench.sc.add(U_RESETAT, 0, 2, note=label)
    bench.sc.add(U_WRLOST, REG["CTRL"], CTRL_ABORT,
                 note="ABORT: its ACK is lost in the reset")
    bench.sc.add(U_WAIT, 12, note="reset and its release")
    regs.reset()
    bench.rd_all(note=f"after {label}")
    bench.sc.add(U_IRQ, 0)
    bench.run(bench.random_seed(), 1, 3, bench.random_mask(),
              label=f"the run after {label}", figure=False)
    bench.clear()

    # A last run on a random mask of every tile word, L the reset value.
    beats = min(prpg.reset_beats, 40)
    bench.eng(ENG_SINGLE, 0, 20)
    bench.run(bench.random_seed(), 2, beats, bench.random_mask(),
              label="random mask", figure=False)
    bench.eng(ENG_ANY, 0, 30)
    bench.sc.add(U_WAIT, 40, note="forwarding after the last run")


UNIT_TESTS = {"lfsr": unit_lfsr, "tam": unit_tam, "fwd": unit_fwd,
              "handover": unit_handover, "regs": unit_regs,
              "abort": unit_abort, "reset": unit_reset, "limits": unit_limits,
              "edges": unit_edges}


# ------------------------------------------------------------ chip level

class ChipBench:
    """Engine, PRPG, N_TILES wrappers and behavioural tiles (INTEST)."""

    MEM_WORDS = 8192
    MAX_CELLS = 512
    MAX_SNAPSHOTS = 4

    def __init__(self, case):
        self.case = case
        self.pre = case.get("tam_pre", 0)
        self.post = case.get("tam_post", 0)
        self.ret = case.get("tam_ret", 0)
        tam_latency = self.pre + 1 + self.post + self.ret
        if case.get("tam_latency", tam_latency) != tam_latency:
            sys.exit("tam_latency must count the PRPG stage and every flop")
        self.params = engine.Params(case.get("n_tiles", 16), case.get("tam_w", 8),
                                    case.get("chain_len", 256), tam_latency)
        self.prpg = Prpg(self.params.n_tiles, self.params.tam_w,
                         self.params.chain_len, case.get("prpg_w", 32))
        self.rng = random.Random(case.get("seed", 1))
        self.cells = self.params.chain_len
        self.chains = engine.balanced_chains(self.params, self.cells)
        if sum(self.chains) > self.MAX_CELLS:
            sys.exit("core chains exceed the tile model's cells")
        self.shift_beats = ceil_div(self.cells, self.params.tam_w)
        self.sc = Script(X_END)
        self.mem = {}
        self.next_word = 0x40
        self.trace = []
        self.trace_words = case.get("trace_words", 1 << 16)
        self.snapshots = []
        self.expected_txt = []
        self.all_tiles = (1 << self.params.n_tiles) - 1
        self.tiles = [None] * self.params.n_tiles
        params = self.params
        self.sc.add(X_CONFIG, params.n_tiles, params.tam_w, params.chain_len,
                    tam_latency | (self.prpg.prpg_w << 8),
                    note="parameters the script assumes")
        self.sc.add(X_SPLIT, self.pre, self.post, self.ret,
                    note="TAM flops before and after the PRPG, on the return")
        for seg, length in enumerate(self.chains):
            self.sc.add(X_CHAIN, seg, length, note=f"core chain {seg}")

    def ewr(self, name, data, note=""):
        self.sc.add(X_EWR, engine.REG[name], data, note=note or f"engine {name}")

    def erd(self, name, exp, mask=0xFFFFFFFF, note=""):
        self.sc.add(X_ERD, engine.REG[name], exp, mask, note=note or f"engine {name}")

    def pwr(self, name, data, note=""):
        self.sc.add(X_PWR, REG[name], data, note=note or f"PRPG {name}")

    def prd(self, name, exp, mask=0xFFFFFFFF, note=""):
        self.sc.add(X_PRD, REG[name], exp, mask, note=note or f"PRPG {name}")

    def broadcast_intest(self):
        cmd = engine.SER_WIR_BCAST | ((engine.OP_INTEST & 0xF) << 16)
        self.ewr("SER_CMD", cmd, note="broadcast WIR INTEST")
        self.sc.add(X_EWAITIDLE, 4000)

    def store(self, words):
        base = self.next_word
        self.next_word += len(words) + 8
        if self.next_word > self.MEM_WORDS:
            sys.exit("pattern memory full")
        for index, word in enumerate(words):
            self.mem[base + index] = word
        return base

    def engine_records(self, start_tiles, pat_count, compare_first=False):
        """Records of an inward run of fault-free tiles that all start in the
        state of `start_tiles` (a Tile): stimulus random, expected from the
        model; with compare_first, pattern 0 compares every position (it
        unloads the state the run starts from). Returns the words and the
        tile after the run."""
        params = self.params
        lanes = params.lanes
        tile = copy.deepcopy(start_tiles)
        seg_len = tile.seg_len
        words = []
        for pat in range(pat_count):
            for beat in range(self.shift_beats):
                stim = self.rng.getrandbits(8) & lanes
                resp = tile.shift(stim)
                mask = 0
                if pat > 0 or compare_first:
                    for seg in range(params.tam_w):
                        if beat < seg_len[seg]:
                            mask |= 1 << seg
                exp = resp if mask else self.rng.getrandbits(8) & lanes
                high = (~lanes) & 0xFF
                words.append((stim | (self.rng.getrandbits(8) & high))
                             | ((exp | (self.rng.getrandbits(8) & high)) << 8)
                             | ((mask | (self.rng.getrandbits(8) & high)) << 16)
                             | (self.rng.getrandbits(8) << 24))
            tile.capture()
        return words, tile

    def engine_run(self, label, pat_count, mask, start_tile, compare_first,
                   during=None):
        """An engine inward run through the PRPG's stage; every active tile
        starts from start_tile's state and passes; exact run time."""
        params = self.params
        words, end_tile = self.engine_records(start_tile, pat_count, compare_first)
        base = self.store(words)
        self.sc.add(X_PRINT, len(self.sc.cmds), note=label)
        self.ewr("PAT_BASE", base * 4)
        self.ewr("PAT_COUNT", pat_count)
        self.ewr("SHIFT_BEATS", self.shift_beats)
        self.ewr("RUN_MODE", 0)
        self.ewr("TILE_MASK0", mask & 0xFFFFFFFF)
        self.ewr("TILE_MASK1", mask >> 32)
        self.ewr("FETCH_TIMEOUT", 0)
        self.ewr("ERROR", engine.ERR_ALL)
        self.ewr("IRQ_STATUS", 1)
        self.ewr("IRQ_EN", 1)
        self.sc.add(X_EARM, note="engine run-time monitor")
        self.ewr("CTRL", engine.CTRL_START, note=f"{label}: engine START")
        if during:
            during(self)
        expected = params.run_time(pat_count, self.shift_beats)
        self.sc.add(X_EWAITIRQ, 4 * expected + 4000)
        self.sc.add(X_ERUNTIME, expected, note=f"engine run time {expected}")
        self.erd("FAIL_MAP0", 0)
        self.erd("FAIL_MAP1", 0)
        self.erd("DONE_MAP0", mask & 0xFFFFFFFF)
        self.erd("DONE_MAP1", mask >> 32)
        self.erd("ABORT_MAP0", 0)
        self.erd("ERROR", 0, note="no engine error")
        for tile in range(params.n_tiles):
            if (mask >> tile) & 1:
                self.sc.add(X_DIAGCHK, tile, 0, 0, note=f"tile {tile} passed")
                self.tiles[tile] = copy.deepcopy(end_tile)
        self.expected_txt.append(f"{label}: engine P={pat_count} "
                                 f"mask=0x{mask:X} run time {expected}")

    def prpg_run(self, label, seed, pat_count, shift_beats, mask):
        """A PRPG run in INTEST: the model's slots at the wrapper pins, each
        tile's core cells after it, run time and registers."""
        prpg = self.prpg
        slots, end_state = prpg.slots(seed, pat_count, shift_beats, mask)
        base = len(self.trace)
        for wpi, tile, kind, beat_j in slots:
            self.trace.append(wpi | (tile << 8) | (kind << 14)
                              | ((beat_j & 0xFFFF) << 16))
        if len(self.trace) > self.trace_words:
            sys.exit("trace too long")
        stimulus = wpi_history(slots)
        for tile in range(self.params.n_tiles):
            if not (mask >> tile) & 1:
                continue
            model_tile = self.tiles[tile]
            for pat in range(pat_count):
                for beat in range(shift_beats):
                    model_tile.shift(stimulus[pat * shift_beats + beat])
                model_tile.capture()
        self.sc.add(X_PRINT, len(self.sc.cmds), note=label)
        self.pwr("SEED", seed)
        self.pwr("PAT_COUNT", pat_count)
        self.pwr("SHIFT_BEATS", shift_beats)
        self.pwr("TILE_MASK0", mask & 0xFFFFFFFF)
        self.pwr("TILE_MASK1", mask >> 32)
        self.pwr("ERROR", ERR_ALL)
        self.pwr("IRQ_STATUS", IRQ_DONE)
        self.pwr("IRQ_EN", IRQ_DONE)
        self.sc.add(X_PARM, base, len(slots),
                    note=f"{label}: {len(slots)} slots at the wrapper pins")
        self.pwr("CTRL", CTRL_START, note=f"{label}: PRPG START")
        cycles = prpg.run_time(pat_count, shift_beats)
        self.sc.add(X_PWAITEND, 4 * cycles + 1000)
        self.sc.add(X_PRUNTIME, cycles, note=f"PRPG run time {cycles}")
        self.prd("STATUS", ST_RUN_END)
        self.prd("RUN_CYCLES", cycles)
        self.prd("LFSR", end_state)
        self.prd("ERROR", 0)
        self.snapshot(f"{label}: core cells")
        self.erd("STATUS", 0, 0x3, note="engine idle")
        self.expected_txt.append(
            f"{label}: PRPG seed=0x{seed:X} P={pat_count} L={shift_beats} "
            f"mask=0x{mask:X} run time {cycles} end G=0x{end_state:X}")

    def snapshot(self, note):
        index = len(self.snapshots)
        if index >= self.MAX_SNAPSHOTS:
            sys.exit("too many cell snapshots")
        cells = []
        for tile in self.tiles:
            value = 0
            for position, bit in enumerate(tile.x):
                value |= bit << position
            cells.append(value)
        self.snapshots.append(cells)
        self.sc.add(X_CELLCHK, index, note=note)

    def write(self, out_dir):
        self.sc.write(out_dir)
        with open(os.path.join(out_dir, "mem.hex"), "w") as mem:
            mem.write("\n".join(f"{self.mem.get(i, 0):08x}"
                                for i in range(self.MEM_WORDS)) + "\n")
        words = self.trace + [0] * (self.trace_words - len(self.trace))
        with open(os.path.join(out_dir, "trace.hex"), "w") as trace:
            trace.write("\n".join(f"{w:08x}" for w in words) + "\n")
        digits = self.MAX_CELLS // 4
        with open(os.path.join(out_dir, "cells.hex"), "w") as cells:
            for index in range(self.MAX_SNAPSHOTS):
                row = (self.snapshots[index] if index < len(self.snapshots)
                       else [0] * self.params.n_tiles)
                for value in row:
                    cells.write(f"{value:0{digits}x}\n")
        with open(os.path.join(out_dir, "expected.txt"), "w") as txt:
            txt.write("\n".join(self.expected_txt) + "\n")


def chip_test(bench):
    """Engine inward run through the stage, a PRPG run in INTEST on part of
    the tiles, a PRPG START refused during an engine run, and engine runs
    afterwards that unload the PRPG's end state (pattern 0 compared) on the
    PRPG's tiles and the untouched state on the others."""
    params = bench.params
    n_tiles = params.n_tiles
    case = bench.case
    bench.sc.add(X_EBUSY, 1, note="eng_busy_i: engine START to its end")
    bench.broadcast_intest()
    golden = engine.Tile(params, bench.chains)
    bench.engine_run("engine run through the PRPG stage", case.get("eng_pats", 4),
                     bench.all_tiles, golden, compare_first=False)
    mask = bench.rng.getrandbits(n_tiles) | 1
    mask &= ~(1 << (n_tiles - 1))
    beats = case.get("prpg_beats", bench.shift_beats)
    bench.prpg_run("PRPG run", bench.rng.getrandbits(bench.prpg.prpg_w) | 1,
                   case.get("prpg_pats", 3), beats, mask)

    def refused(b):
        b.sc.add(X_WAIT, 3 * n_tiles, note="the engine run is under way")
        b.pwr("CTRL", CTRL_START, note="PRPG START while the engine runs")
        b.sc.add(X_NOPRPG, note="no PRPG slot: everything forwarded")
        b.prd("ERROR", ERR_START_ENGINE, note="START_ENGINE")
        b.prd("STATUS", ST_RUN_END | ST_ENG_BUSY, note="the PRPG's last run")

    prpg_tile = copy.deepcopy(bench.tiles[0])
    bench.engine_run("engine run after the PRPG, its tiles", case.get("eng_pats", 4),
                     mask, prpg_tile, compare_first=True, during=refused)
    rest = bench.all_tiles & ~mask
    if rest:
        bench.engine_run("engine run after the PRPG, the other tiles", 2, rest,
                         copy.deepcopy(bench.tiles[n_tiles - 1]), compare_first=True)
    # A second PRPG run on every tile, a short L (chains partly shifted).
    for tile in range(n_tiles):
        if bench.tiles[tile] is None:
            sys.exit("tile without a known state")
    bench.prpg_run("PRPG run on every tile, short beats",
                   bench.rng.getrandbits(bench.prpg.prpg_w) | 1, 2,
                   max(1, bench.shift_beats // 2), bench.all_tiles)
    # Records are broadcast: one engine run for each group of tiles the
    # model has in the same state.
    groups = {}
    for tile in range(n_tiles):
        groups.setdefault(tuple(map(tuple, bench.tiles[tile].state)), []).append(tile)
    for index, tiles in enumerate(groups.values()):
        group = sum(1 << tile for tile in tiles)
        bench.engine_run(f"engine run after it, tile group {index}", 2, group,
                         copy.deepcopy(bench.tiles[tiles[0]]), compare_first=True)


# ---------------------------------------------------------------------------

def read_case(path):
    case = {}
    with open(path) as case_file:
        for line in case_file:
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            key, value = (part.strip() for part in line.split("=", 1))
            try:
                case[key] = int(value, 0)
            except ValueError:
                case[key] = value
    return case


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--check", action="store_true",
                        help="prove the chapter's tables and exit")
    parser.add_argument("--case")
    parser.add_argument("--out")
    args = parser.parse_args()
    if args.check:
        failures = check_tables(print)
        print(f"model check: {failures} failures")
        if failures:
            sys.exit(1)
    if args.case:
        if not args.out:
            parser.error("--case needs --out")
        case = read_case(args.case)
        test = str(case.get("test", ""))
        if test == "chip":
            bench = ChipBench(case)
            chip_test(bench)
        elif test in UNIT_TESTS:
            bench = UnitBench(case)
            UNIT_TESTS[test](bench)
        else:
            sys.exit(f"unknown test '{test}' in {args.case}")
        bench.write(args.out)
    elif not args.check:
        parser.error("give --check or --case")


if __name__ == "__main__":
    main()
