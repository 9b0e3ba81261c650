"""herd_tam_misr reference model, written from the MISR chapter of the
specification, and the generator of the MISR tests' input files.

Usage:
  python3 model/herd_tam_misr_model.py --check
  python3 model/herd_tam_misr_model.py --case tests/cases/<case> --out <rundir>

--check proves the chapter's figures: each polynomial primitive (order of x
is 2^W - 1 and no smaller for any prime factor), the feedback masks from the
taps, the MISR step equal to S' = x S + D mod p(x), the chapter's signature
examples, the vote examples and the RAM sizes under the 4,096-bit limit.

--case writes, for $readmemh, at unit level: stim.hex (every clock's inputs
of the MISR: reset, control slave request, WPC strobes, WPO), exp.hex (every
clock's expected outputs: ACK, ERR, STALL, IRQ and read data under a mask,
from the clock-accurate model below), meta.hex and, for a case with x_wpo,
xmask.hex (the WPO bits the model never samples); at chip level: script.hex
(the chip testbench's command stream) and mem.hex (the engine's pattern
memory); and, for people, steps.txt or script.txt and expected.txt.
Standard library only.
"""

import argparse
import copy
import os
import random
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import herd_tam_model as engine  # noqa: E402
import herd_tam_prpg_model as prpgm  # noqa: E402

# ---------------------------------------------------------------------------
# The chapter's figures
# ---------------------------------------------------------------------------

WIDTHS = (16, 24, 32)
# Taps k of the maximum-length table, read as exponents of p(x).
TAPS = {16: (16, 15, 13, 4), 24: (24, 23, 22, 17), 32: (32, 22, 2, 1)}
# Feedback mask P: coefficients of x^0 .. x^(W-1) of p(x).
FEEDBACK = {16: 0xA011, 24: 0xC20001, 32: 0x00400007}
# (W, LANE_MASK, seed, WPO values, signatures after each compaction).
EXAMPLES = (
    (16, 0xFF, 0xACE1, (0x5A, 0x00, 0xFF, 0x81, 0x3C),
     (0xF989, 0x5303, 0xA6F9, 0xED62, 0x7AE9)),
    (32, 0x0F, 0x1, (0x5A, 0x00, 0xFF, 0x81, 0x3C),
     (0x8, 0x10, 0x2F, 0x5F, 0xB2)),
    (24, 0xFF, 0x800000, (0x01, 0x02), (0xC20000, 0x460003)),
)
RAM_LIMIT = 4096

MAX_TILES = 64
ID_VALUE = 0x4D530100

REG = {
    "ID": 0x00, "CONFIG": 0x04, "CTRL": 0x08, "STATUS": 0x0C, "ERROR": 0x10,
    "IRQ_EN": 0x14, "IRQ_STATUS": 0x18, "SEED": 0x20, "GOLDEN": 0x24,
    "SHIFT_COUNT": 0x28, "MODE": 0x2C, "TILE_MASK0": 0x30,
    "TILE_MASK1": 0x34, "LANE_MASK": 0x38, "FAIL_MAP0": 0x40,
    "FAIL_MAP1": 0x44, "OUTLIER_MAP0": 0x48, "OUTLIER_MAP1": 0x4C,
    "ACTIVE_MAP0": 0x58, "ACTIVE_MAP1": 0x5C, "SLOT_COUNT": 0x60,
    "MAJ_VALUE": 0x64, "VOTE": 0x68, "SIG_INDEX": 0x70, "SIG_VALUE": 0x74,
}
REG_NAME = {offset: name for name, offset in REG.items()}
RO_REGS = ("ID", "CONFIG", "STATUS", "FAIL_MAP0", "FAIL_MAP1",
           "OUTLIER_MAP0", "OUTLIER_MAP1", "ACTIVE_MAP0", "ACTIVE_MAP1",
           "SLOT_COUNT", "MAJ_VALUE", "VOTE", "SIG_VALUE")

CTRL_ARM, CTRL_STOP, CTRL_ANALYSE = 1, 2, 4
ST_BUSY, ST_ARMED, ST_DRAIN, ST_ANALYSING = 0x1, 0x2, 0x4, 0x8
ST_COMPACT_END, ST_BY_COUNT, ST_ANALYSED = 0x10, 0x20, 0x40
ST_MAJORITY, ST_NO_MAJORITY, ST_ANY_FAIL = 0x80, 0x100, 0x200
ERR_ARM_BUSY, ERR_ARM_EMPTY, ERR_ANALYSE_BUSY = 0x1, 0x2, 0x4
ERR_ANALYSE_EMPTY, ERR_STROBE = 0x8, 0x10
ERR_ALL = 0x1F
IRQ_DONE, IRQ_ERROR, IRQ_ANALYSED = 0x1, 0x2, 0x4
MODE_AUTO = 0x1

IDLE, ARMED, DRAIN, ANALYSE = "IDLE", "ARMED", "DRAIN", "ANALYSE"

# wpc_t of one tile: {shift, capture, update}.
WPC_SHIFT, WPC_CAPTURE, WPC_UPDATE = 4, 2, 1


def ceil_div(num, den):
    return -(-num // den)


# ---------------------------------------------------------------------------
# Signature (chapter, Signature)
# ---------------------------------------------------------------------------

def misr_step(sig, data, width):
    """S' = ((S << 1) mod 2^W) ^ (S[W-1] ? P : 0) ^ D."""
    top = (sig >> (width - 1)) & 1
    nxt = (sig << 1) & ((1 << width) - 1)
    if top:
        nxt ^= FEEDBACK[width]
    return nxt ^ data


def compact(seed, stream, width):
    sig = seed
    for data in stream:
        sig = misr_step(sig, data, width)
    return sig


def poly_of_taps(width):
    poly = 1
    for tap in TAPS[width]:
        poly |= 1 << tap
    return poly


def poly_mulmod(left, right, modulus, width):
    result = 0
    while right:
        if right & 1:
            result ^= left
        right >>= 1
        left <<= 1
        if (left >> width) & 1:
            left ^= modulus
    return result


def poly_powmod(base, exponent, modulus, width):
    result = 1
    while exponent:
        if exponent & 1:
            result = poly_mulmod(result, base, modulus, width)
        base = poly_mulmod(base, base, modulus, width)
        exponent >>= 1
    return result


def prime_factors(number):
    factors, div = [], 2
    while div * div <= number:
        while number % div == 0:
            if div not in factors:
                factors.append(div)
            number //= div
        div += 1
    if number > 1:
        factors.append(number)
    return factors


def vote(signatures, active):
    """The chapter's two sweeps over tiles 0..N-1 of the active map:
    returns maj_value, maj_count, active_count, outlier map, majority."""
    maj_value, counter, active_count = 0, 0, 0
    for tile, sig in enumerate(signatures):
        if not (active >> tile) & 1:
            continue
        active_count += 1
        if counter == 0:
            maj_value, counter = sig, 1
        elif sig == maj_value:
            counter += 1
        else:
            counter -= 1
    maj_count, outliers = 0, 0
    for tile, sig in enumerate(signatures):
        if not (active >> tile) & 1:
            continue
        if sig == maj_value:
            maj_count += 1
        else:
            outliers |= 1 << tile
    return maj_value, maj_count, active_count, outliers, 2 * maj_count > active_count


def check_figures(log):
    failures = 0

    def verdict(ok, what):
        nonlocal failures
        if not ok:
            failures += 1
        log(f"{'ok  ' if ok else 'FAIL'} {what}")

    for width in WIDTHS:
        poly = poly_of_taps(width)
        verdict(poly & ((1 << width) - 1) == FEEDBACK[width],
                f"W={width}: feedback mask 0x{FEEDBACK[width]:X} from the taps")
        order = (1 << width) - 1
        ok = poly_powmod(2, order, poly, width) == 1
        for prime in prime_factors(order):
            ok = ok and poly_powmod(2, order // prime, poly, width) != 1
        verdict(ok, f"W={width}: p(x) primitive (order of x is 2^{width} - 1, "
                f"prime factors {prime_factors(order)})")
        rng = random.Random(width)
        ok = True
        for _ in range(2000):
            sig = rng.getrandbits(width)
            data = rng.getrandbits(8)
            want = poly_mulmod(sig, 2, poly, width) ^ data
            ok = ok and misr_step(sig, data, width) == want
        verdict(ok, f"W={width}: one step is x S + D mod p(x) (2,000 random)")
        for tiles in (4, 16, 64):
            bits = tiles * width
            verdict(bits <= RAM_LIMIT, f"RAM {tiles} x {width} = {bits} bits")
    for width, lanes, seed, wpo, sigs in EXAMPLES:
        got, sig = [], seed
        for value in wpo:
            sig = misr_step(sig, value & lanes, width)
            got.append(sig)
        verdict(tuple(got) == sigs, f"example W={width} seed 0x{seed:X}: "
                + ", ".join(f"0x{value:X}" for value in got))
    a_sig, b_sig, c_sig = 0xA, 0xB, 0xC
    result = vote([a_sig, b_sig, a_sig, c_sig, a_sig], 0x1F)
    verdict(result == (a_sig, 3, 5, 0b01010, True), "vote example A, B, A, C, A")
    result = vote([a_sig, b_sig, c_sig, a_sig], 0xF)
    verdict(result == (c_sig, 1, 4, 0b1011, False), "vote example A, B, C, A")
    return failures


# ---------------------------------------------------------------------------
# Clock-accurate model of the block (chapter: Observation, Signature store,
# Compaction, The analyses, Signature window, Registers, Errors and resets)
# ---------------------------------------------------------------------------

class Params:
    def __init__(self, n_tiles=16, tam_w=8, sig_w=32, latency=0):
        if (sig_w not in WIDTHS or not 4 <= n_tiles <= 64 or not 1 <= tam_w <= 8
                or not 0 <= latency <= 3):
            raise ValueError("parameters outside the chapter's ranges")
        self.n_tiles = n_tiles
        self.tam_w = tam_w
        self.sig_w = sig_w
        self.latency = latency
        self.lanes = (1 << tam_w) - 1
        self.sig_mask = (1 << sig_w) - 1
        self.all_tiles = (1 << n_tiles) - 1

    @property
    def config_word(self):
        return (self.n_tiles | (self.tam_w << 8) | (self.latency << 12)
                | (self.sig_w << 16))


class Misr:
    """State after an edge; outputs() gives the outputs of the next clock and
    edge() applies one clock's inputs at the edge ending it.

    Where the chapter leaves the exact edge of an effect open (which of the
    accept and the command edge sets a refused command's error bit; when
    ERROR.STROBE and SLOT_COUNT change around the sample edge), the model
    picks one edge and marks the register bits and irq_o as unsure for the
    clocks that differ; the testbench does not compare unsure bits."""

    def __init__(self, params, exact_sweep=False):
        self.p = params
        self.exact_sweep = exact_sweep
        self.edge_no = -1
        self.ram = [0] * params.n_tiles
        self.reset()
        self.sync = [0, 0]
        self.unsure = {}
        self.irq_unsure_until = -1
        self.log = []

    # -- reset ---------------------------------------------------------------
    def reset(self):
        p = self.p
        self.seed_r = 0
        self.golden_r = 0
        self.shift_count_r = 0
        self.mode_r = 0
        self.tile_mask_r = 0
        self.lane_mask_r = p.lanes
        self.irq_en = 0
        self.sig_index = 0
        self.error = 0
        self.irq_done = 0
        self.irq_analysed = 0
        self.pulse = None
        self.state = IDLE
        self.drain_count = 0
        self.drain_by_count = 0
        self.active = 0
        self.lane_mask_l = 0
        self.seed_l = 0
        self.shift_count_l = 0
        self.mode_l = 0
        self.golden_l = 0
        self.valid = 0
        self.slot_count = 0
        self.compact_end = 0
        self.by_count = 0
        self.analysed = 0
        self.majority = 0
        self.no_majority = 0
        self.fail_map = 0
        self.outlier_map = 0
        self.maj_value = 0
        self.maj_count = 0
        self.active_count = 0
        self.bm_counter = 0
        self.analyse_start = None
        self.obs_pipe = [None] * self.p.latency
        self.prev_aligned = None
        self.s1 = None
        self.s2 = None
        self.ack = 0
        self.err = 0
        self.stall = 0
        self.dat = 0
        # The window read register is datapath; after the release it loads
        # the seed (0) at the first edge.
        self.portb = 0

    # -- helpers -------------------------------------------------------------
    def busy(self):
        return self.pulse in ("arm", "analyse") or self.state != IDLE

    def in_reset(self):
        return self.sync[1] == 0

    def entry(self, tile):
        if tile >= self.p.n_tiles:
            return 0
        if (self.valid >> tile) & 1:
            return self.ram[tile]
        return self.seed_l

    def mark_unsure(self, name, mask, until):
        old_mask, old_until = self.unsure.get(name, (0, -1))
        if old_until < self.edge_no:
            old_mask = 0
        self.unsure[name] = (old_mask | mask, max(until, old_until))

    def unsure_mask(self, name, accept_edge):
        mask, until = self.unsure.get(name, (0, -1))
        return mask if accept_edge <= until else 0

    def status(self):
        value = ST_BUSY if self.busy() else 0
        value |= {IDLE: 0, ARMED: ST_ARMED, DRAIN: ST_DRAIN,
                  ANALYSE: ST_ANALYSING}[self.state]
        value |= ST_COMPACT_END if self.compact_end else 0
        value |= ST_BY_COUNT if self.by_count else 0
        value |= ST_ANALYSED if self.analysed else 0
        value |= ST_MAJORITY if self.majority else 0
        value |= ST_NO_MAJORITY if self.no_majority else 0
        value |= ST_ANY_FAIL if self.fail_map else 0
        return value

    def irq_status(self):
        return (self.irq_done | (IRQ_ERROR if self.error else 0)
                | (IRQ_ANALYSED if self.irq_analysed else 0))

    def irq(self):
        return 1 if self.irq_status() & self.irq_en else 0

    def read_value(self, name):
        p = self.p
        if name == "ID":
            return ID_VALUE
        if name == "CONFIG":
            return p.config_word
        if name == "CTRL":
            return 0
        if name == "STATUS":
            return self.status()
        if name == "ERROR":
            return self.error
        if name == "IRQ_EN":
            return self.irq_en
        if name == "IRQ_STATUS":
            return self.irq_status()
        if name == "SEED":
            return self.seed_r
        if name == "GOLDEN":
            return self.golden_r
        if name == "SHIFT_COUNT":
            return self.shift_count_r
        if name == "MODE":
            return self.mode_r
        if name == "TILE_MASK0":
            return self.tile_mask_r & 0xFFFFFFFF
        if name == "TILE_MASK1":
            return self.tile_mask_r >> 32
        if name == "LANE_MASK":
            return self.lane_mask_r
        if name == "FAIL_MAP0":
            return self.fail_map & 0xFFFFFFFF
        if name == "FAIL_MAP1":
            return self.fail_map >> 32
        if name == "OUTLIER_MAP0":
            return self.outlier_map & 0xFFFFFFFF
        if name == "OUTLIER_MAP1":
            return self.outlier_map >> 32
        if name == "ACTIVE_MAP0":
            return self.active & 0xFFFFFFFF
        if name == "ACTIVE_MAP1":
            return self.active >> 32
        if name == "SLOT_COUNT":
            return self.slot_count
        if name == "MAJ_VALUE":
            return self.maj_value
        if name == "VOTE":
            return self.maj_count | (self.active_count << 16)
        if name == "SIG_INDEX":
            return self.sig_index
        if name == "SIG_VALUE":
            return self.portb
        raise KeyError(name)

    def read_unsure(self, name, accept_edge):
        """Bits of a read accepted at accept_edge that are not compared."""
        mask = self.unsure_mask(name, accept_edge)
        if name == "IRQ_STATUS":
            mask |= IRQ_ERROR if self.unsure_mask("ERROR", accept_edge) else 0
        if not self.exact_sweep and self.state == ANALYSE:
            # Partial results while the sweeps run are checked only in the
            # sweep test.
            if name in ("FAIL_MAP0", "FAIL_MAP1", "OUTLIER_MAP0",
                        "OUTLIER_MAP1", "MAJ_VALUE", "VOTE"):
                mask = 0xFFFFFFFF
            if name == "STATUS":
                mask |= ST_ANY_FAIL
        return mask

    # -- outputs of the clock after the last edge ------------------------------
    def outputs(self, rst_n):
        if not rst_n or self.in_reset():
            return {"ack": 0, "err": 0, "stall": 0, "irq": 0, "dat": None}
        return {"ack": self.ack, "err": self.err, "stall": self.stall,
                "irq": self.irq(), "dat": self.dat}

    def irq_sure(self, clock):
        """irq_o in clock `clock` (ending at edge `clock`) is compared."""
        return clock > self.irq_unsure_until

    # -- one edge ----------------------------------------------------------------
    def edge(self, inp):
        """Apply the inputs of the clock ending at this edge. Returns a dict
        with 'accepted' (True if a request was accepted) and event notes."""
        self.edge_no += 1
        edge_no = self.edge_no
        p = self.p
        info = {"accepted": False}
        if not inp["rst_n"]:
            self.reset()
            self.sync = [0, 0]
            return info
        if self.in_reset():
            self.sync = [1, self.sync[0]]
            # The block's flops are held in reset at this edge; the window
            # read register, a datapath flop, loads the reset seed.
            return info
        # -- control slave --------------------------------------------------
        accepted = inp["cyc"] and inp["stb"] and not self.stall
        next_ack, next_err, next_stall, next_dat = 0, 0, 0, self.dat
        command = None
        writes = {}
        error_set = 0
        if accepted:
            info["accepted"] = True
            offset = inp["adr"] & 0xFC
            name = REG_NAME.get(offset)
            if name is None:
                next_err = 1
            else:
                next_ack = 1
                if inp["we"]:
                    bytemask = 0
                    for lane in range(4):
                        if (inp["sel"] >> lane) & 1:
                            bytemask |= 0xFF << (8 * lane)
                    writes[name] = (inp["dat"], bytemask)
                    if name == "SIG_INDEX":
                        next_stall = 1
                else:
                    next_dat = self.read_value(name)
                    info["read"] = name
        # -- command checks at the accept edge --------------------------------
        next_pulse = None
        if "CTRL" in writes:
            data, bytemask = writes["CTRL"]
            bits = data & bytemask
            if bits & CTRL_STOP:
                command = "stop"
            elif bits & CTRL_ARM:
                command = "arm"
            elif bits & CTRL_ANALYSE:
                command = "analyse"
            if command == "stop":
                next_pulse = "stop"
            elif command == "arm":
                if self.busy():
                    error_set |= ERR_ARM_BUSY
                elif self.tile_mask_r == 0:
                    error_set |= ERR_ARM_EMPTY
                else:
                    next_pulse = "arm"
            elif command == "analyse":
                if self.busy():
                    error_set |= ERR_ANALYSE_BUSY
                elif self.active == 0:
                    error_set |= ERR_ANALYSE_EMPTY
                else:
                    next_pulse = "analyse"
            if error_set:
                # Set at the accept edge here; the command edge after it is
                # equally possible.
                self.mark_unsure("ERROR", error_set, edge_no + 1)
                self.irq_unsure_until = max(self.irq_unsure_until, edge_no + 1)
            info["command"] = command
        # -- observation: the slot aligned in this clock ----------------------
        strobes = inp["wpc"]
        shift_tiles = [t for t in range(p.n_tiles)
                       if strobes[t] & WPC_SHIFT and not strobes[t] & WPC_CAPTURE]
        if not shift_tiles:
            obs = None
        elif len(shift_tiles) == 1:
            obs = shift_tiles[0]
        else:
            obs = "many"
        if p.latency:
            aligned = self.obs_pipe[-1]
            next_obs_pipe = [obs] + self.obs_pipe[:-1]
        else:
            aligned = obs
            next_obs_pipe = []
        stop_taken = self.pulse == "stop" and self.state == ARMED
        armed = self.state == ARMED and not stop_taken
        compacted = None
        count_end = False
        strobe_error = False
        if armed and aligned is not None:
            if aligned == "many":
                strobe_error = True
            elif self.prev_aligned == aligned:
                strobe_error = True
            elif (self.active >> aligned) & 1:
                data = inp["wpo"][aligned] & self.lane_mask_l
                compacted = (aligned, data)
                if self.shift_count_l and self.slot_count + 1 == self.shift_count_l:
                    count_end = True
        if strobe_error:
            error_set |= ERR_STROBE
            self.mark_unsure("ERROR", ERR_STROBE, edge_no + 3)
            self.irq_unsure_until = max(self.irq_unsure_until, edge_no + 3)
            info["strobe_error"] = True
        next_prev_aligned = aligned if isinstance(aligned, int) else None
        if compacted is not None:
            info["compacted"] = compacted
            self.mark_unsure("SLOT_COUNT", 0xFFFFFFFF, edge_no + 3)
        # -- RMW pipeline ---------------------------------------------------
        write = None
        if self.s2 is not None:
            tile, data, old = self.s2
            write = (tile, misr_step(old, data, p.sig_w))
        next_s2 = None
        if self.s1 is not None:
            tile, data = self.s1
            next_s2 = (tile, data, self.entry(tile))
        next_s1 = compacted
        # -- window read register -------------------------------------------
        next_portb = self.entry(self.sig_index)
        # -- commit: register writes; latches below take the values from
        # before this edge.
        before = {"seed": self.seed_r, "golden": self.golden_r,
                  "count": self.shift_count_r, "mode": self.mode_r,
                  "mask": self.tile_mask_r, "lanes": self.lane_mask_r}
        for name, (data, bytemask) in writes.items():
            self.apply_write(name, data, bytemask)
        self.error |= error_set
        # -- pipeline commit -----------------------------------------------
        if write is not None:
            tile, value = write
            self.ram[tile] = value
            self.valid |= 1 << tile
        self.s2 = next_s2
        self.s1 = next_s1
        self.obs_pipe = next_obs_pipe
        self.prev_aligned = next_prev_aligned
        self.portb = next_portb
        if compacted is not None:
            self.slot_count = min(self.slot_count + 1, 0xFFFFFFFF)
        # -- states ---------------------------------------------------------
        pulse = self.pulse
        self.pulse = next_pulse
        if self.state == ARMED and (stop_taken or count_end):
            self.state = DRAIN
            self.drain_count = 0
            self.drain_by_count = 1 if (count_end and not stop_taken) else 0
            info["compaction_end"] = edge_no
        elif self.state == DRAIN:
            if self.drain_count == 1:
                self.compact_end = 1
                self.by_count = self.drain_by_count
                self.irq_done = 1
                info["compact_end"] = edge_no
                if self.mode_l & MODE_AUTO:
                    self.start_analysis(edge_no, before["golden"])
                else:
                    self.state = IDLE
            else:
                self.drain_count += 1
        elif self.state == ANALYSE:
            self.sweep_step(edge_no, info)
        if pulse == "arm" and self.state == IDLE:
            self.active = before["mask"]
            self.lane_mask_l = before["lanes"]
            self.seed_l = before["seed"]
            self.shift_count_l = before["count"]
            self.mode_l = before["mode"]
            self.valid = 0
            self.slot_count = 0
            self.compact_end = 0
            self.by_count = 0
            self.clear_results()
            self.state = ARMED
            info["armed"] = edge_no
        elif pulse == "analyse" and self.state == IDLE:
            self.start_analysis(edge_no, before["golden"])
        # -- bus outputs ----------------------------------------------------
        self.ack, self.err, self.stall, self.dat = next_ack, next_err, next_stall, next_dat
        return info

    def clear_results(self):
        self.fail_map = 0
        self.outlier_map = 0
        self.maj_value = 0
        self.maj_count = 0
        self.active_count = 0
        self.bm_counter = 0
        self.analysed = 0
        self.majority = 0
        self.no_majority = 0

    def start_analysis(self, edge_no, golden):
        self.golden_l = golden
        self.clear_results()
        self.state = ANALYSE
        self.analyse_start = edge_no

    def sweep_step(self, edge_no, info):
        """Tile j (j = edge - S - 2) is processed at this edge."""
        n_tiles = self.p.n_tiles
        j = edge_no - self.analyse_start - 2
        if 0 <= j < 2 * n_tiles:
            tile = j % n_tiles
            sig = self.entry(tile)
            if (self.active >> tile) & 1:
                if j < n_tiles:
                    if sig != self.golden_l:
                        self.fail_map |= 1 << tile
                    self.active_count += 1
                    if self.bm_counter == 0:
                        self.maj_value = sig
                        self.bm_counter = 1
                    elif sig == self.maj_value:
                        self.bm_counter += 1
                    else:
                        self.bm_counter -= 1
                else:
                    if sig == self.maj_value:
                        self.maj_count += 1
                    else:
                        self.outlier_map |= 1 << tile
        if edge_no == self.analyse_start + 2 * n_tiles + 1:
            self.majority = 1 if 2 * self.maj_count > self.active_count else 0
            self.no_majority = 1 - self.majority
            self.analysed = 1
            self.irq_analysed = 1
            self.state = IDLE
            info["analysis_end"] = edge_no

    def apply_write(self, name, data, bytemask):
        p = self.p

        def merged(old):
            return (old & ~bytemask) | (data & bytemask)

        if name == "SEED":
            self.seed_r = merged(self.seed_r) & p.sig_mask
        elif name == "GOLDEN":
            self.golden_r = merged(self.golden_r) & p.sig_mask
        elif name == "SHIFT_COUNT":
            self.shift_count_r = merged(self.shift_count_r) & 0xFFFFFFFF
        elif name == "MODE":
            self.mode_r = merged(self.mode_r) & MODE_AUTO
        elif name == "TILE_MASK0":
            low = merged(self.tile_mask_r & 0xFFFFFFFF)
            self.tile_mask_r = ((self.tile_mask_r & ~0xFFFFFFFF) | low) & p.all_tiles
        elif name == "TILE_MASK1":
            high = merged(self.tile_mask_r >> 32) & 0xFFFFFFFF
            self.tile_mask_r = ((self.tile_mask_r & 0xFFFFFFFF) | (high << 32)) & p.all_tiles
        elif name == "LANE_MASK":
            self.lane_mask_r = merged(self.lane_mask_r) & p.lanes
        elif name == "IRQ_EN":
            self.irq_en = merged(self.irq_en) & 0x7
        elif name == "SIG_INDEX":
            self.sig_index = merged(self.sig_index) & 0x3F
        elif name == "ERROR":
            self.error &= ~(data & bytemask & ERR_ALL)
        elif name == "IRQ_STATUS":
            clear = data & bytemask
            if clear & IRQ_DONE:
                self.irq_done = 0
            if clear & IRQ_ANALYSED:
                self.irq_analysed = 0
        # CTRL acts through the pulse; read-only registers ignore writes.


# ---------------------------------------------------------------------------
# Unit test generation: every clock's inputs and expected outputs
# ---------------------------------------------------------------------------

# Clocks at the start whose outputs are not compared (the trace starts with
# rst_n low; Icarus starts from X).
SKIP_CLOCKS = 2
EXP_BITS = 96


class UnitBench:
    """Builds one unit test clock by clock against the model."""

    MAX_CLOCKS = 1 << 17

    def __init__(self, case):
        self.case = case
        self.p = Params(case.get("n_tiles", 16), case.get("tam_w", 8),
                        case.get("sig_w", 32), case.get("latency", 0))
        self.model = Misr(self.p, exact_sweep=bool(case.get("exact_sweep", 0)))
        self.rng = random.Random(case.get("seed", 1))
        self.clock = 0
        self.tam = {}
        self.wpo = {}
        self.stim = []
        self.exp = []
        self.read_checks = {}
        self.ack_clock = -1
        self.rst_n = 0
        self.step_id = 0
        self.steps = ["reset at start"]
        self.reads_checked = 0
        self.compacted = 0
        self.last_info = {}
        self.events = []
        self.pending_mask = 0xFFFFFFFF
        # Idle clocks drive STB without CYC (or CYC without STB in an ACK
        # clock) with a random request: the slave must ignore them.
        self.ghost_idle = False
        # WPO bits the model never samples are unknown (xmask.hex): every
        # bit of every tile in every clock but the lanes of LANE_MASK of a
        # compacted slot.
        self.x_wpo = bool(case.get("x_wpo", 0))
        self.xmask = []

    # -- one clock ------------------------------------------------------------
    def note(self, text):
        self.step_id += 1
        self.steps.append(text)

    def tick(self, req=None, ghost=None):
        p = self.p
        n = self.clock
        if n >= self.MAX_CLOCKS:
            sys.exit(f"test longer than {self.MAX_CLOCKS} clocks")
        wpc = self.tam.pop(n, None) or [0] * p.n_tiles
        wpo_word = self.rng.getrandbits(p.n_tiles * p.tam_w)
        wpo = [(wpo_word >> (t * p.tam_w)) & p.lanes for t in range(p.n_tiles)]
        for tile, value in self.wpo.pop(n, {}).items():
            wpo[tile] = value
        if req is not None:
            we, adr, dat, sel = req
            cyc, stb = 1, 1
        elif ghost is not None or self.ghost_idle:
            if ghost is None:
                ghost = (self.rng.getrandbits(1), self.rng.getrandbits(8),
                         self.rng.getrandbits(32), self.rng.getrandbits(4))
            we, adr, dat, sel = ghost
            # Never both: in the clock of an ACK the master holds CYC.
            cyc, stb = (1, 0) if self.ack_clock == n else (0, 1)
        else:
            # Idle request lines carry junk the slave must ignore.
            we = self.rng.getrandbits(1)
            adr = self.rng.getrandbits(8)
            dat = self.rng.getrandbits(32)
            sel = self.rng.getrandbits(4)
            cyc = 1 if self.ack_clock == n else 0
            stb = 0
        out = self.model.outputs(self.rst_n)
        will_accept = (req is not None and self.rst_n and not self.model.in_reset()
                       and not out["stall"])
        if will_accept and not we:
            name = REG_NAME.get(adr & 0xFC)
            if name is not None:
                mask = self.pending_mask & ~self.model.read_unsure(name, n)
                self.read_checks[n + 1] = mask & 0xFFFFFFFF
        mask = self.read_checks.pop(n, 0)
        if out["dat"] is None:
            mask = 0
        if mask:
            self.reads_checked += 1
        chk_bus = 1 if n >= SKIP_CLOCKS else 0
        chk_irq = 1 if (n >= SKIP_CLOCKS and self.model.irq_sure(n)) else 0
        wpc_word = 0
        for tile, strobe in enumerate(wpc):
            wpc_word |= (strobe & 7) << (3 * tile)
        wpo_word = 0
        for tile, value in enumerate(wpo):
            wpo_word |= (value & p.lanes) << (p.tam_w * tile)
        base = p.n_tiles * p.tam_w
        word = wpo_word | (wpc_word << base)
        base += 3 * p.n_tiles
        word |= (sel << base) | (dat << (base + 4)) | (adr << (base + 36))
        word |= (we << (base + 44)) | (stb << (base + 45)) | (cyc << (base + 46))
        word |= self.rst_n << (base + 47)
        self.stim.append(word)
        dat_exp = out["dat"] or 0
        exp = (dat_exp & mask) | (mask << 32) | (out["ack"] << 64) | (out["err"] << 65)
        exp |= (out["stall"] << 66) | (out["irq"] << 67) | (chk_bus << 68)
        exp |= (chk_irq << 69) | ((self.step_id & 0xFFFF) << 70)
        self.exp.append(exp)
        info = self.model.edge({"rst_n": self.rst_n, "cyc": cyc, "stb": stb,
                                "we": we, "adr": adr, "dat": dat, "sel": sel,
                                "wpc": wpc, "wpo": wpo})
        if info.get("compacted"):
            self.compacted += 1
        if self.x_wpo:
            xmask = (1 << (p.n_tiles * p.tam_w)) - 1
            if info.get("compacted"):
                tile, _ = info["compacted"]
                xmask &= ~(self.model.lane_mask_l << (p.tam_w * tile))
            self.xmask.append(xmask)
        self.last_info = info
        for key in ("armed", "compaction_end", "compact_end", "analysis_end"):
            if key in info:
                self.events.append((key, info[key]))
        if info["accepted"]:
            self.ack_clock = n + 1
        self.clock += 1
        return info

    def idle(self, clocks=1):
        for _ in range(clocks):
            self.tick()

    def ghost(self, we, offset, data=0, sel=0xF):
        """One clock of a request with STB and no CYC: not accepted."""
        adr = (offset & 0xFC) | self.rng.getrandbits(2)
        info = self.tick(ghost=(we, adr, data & 0xFFFFFFFF, sel))
        if info["accepted"]:
            sys.exit("model self-check: a request without CYC was accepted")

    # -- control slave ----------------------------------------------------------
    def access(self, we, offset, data=0, sel=0xF, mask=0xFFFFFFFF, expect=None):
        """One request, back to back with the previous one; returns the
        accept edge. `expect` cross-checks the model's read value."""
        adr = (offset & 0xFC) | self.rng.getrandbits(2)
        self.pending_mask = 0 if we else mask
        for _ in range(4):
            name = REG_NAME.get(offset & 0xFC)
            value = None
            if not we and name is not None and not self.model.stall:
                value = self.model.read_value(name)
            info = self.tick((we, adr, data & 0xFFFFFFFF, sel))
            if info["accepted"]:
                if expect is not None and value is not None and \
                        (value & mask) != (expect & mask):
                    sys.exit(f"model self-check: {name} = 0x{value:X}, "
                             f"expected 0x{expect:X} (step {self.steps[-1]})")
                return self.clock - 1
        sys.exit("request not accepted within 4 clocks")

    def wr(self, name, data, sel=0xF):
        return self.access(1, REG[name], data, sel)

    def rd(self, name, mask=0xFFFFFFFF, expect=None):
        return self.access(0, REG[name], mask=mask, expect=expect)

    def value(self, name):
        return self.model.read_value(name)

    def rd_all(self, note="every register"):
        self.note(note)
        for name in REG:
            self.rd(name)

    # -- TAM ----------------------------------------------------------------
    def put(self, clock, tile, strobe, data=None):
        if clock < self.clock:
            sys.exit("slot scheduled in the past")
        row = self.tam.setdefault(clock, [0] * self.p.n_tiles)
        row[tile] |= strobe
        if data is not None:
            at = clock + self.p.latency
            slot = self.wpo.setdefault(at, {})
            if slot.get(tile, data) != data:
                sys.exit("two WPO values for one tile and clock")
            slot[tile] = data & self.p.lanes

    def round_robin(self, start, beats, pats, strobe_mask, data, gap=0):
        """The inward beat protocol from `start`: per pattern `beats` shift
        beats and a capture beat, one slot a clock for tiles 0..N-1, strobes
        for the tiles of strobe_mask; `gap` idle clocks after each beat (a
        stalled engine). data(tile, index) gives the response of the tile's
        index-th shift slot. Returns the clock after the last slot and the
        data per tile."""
        p = self.p
        clock = start
        streams = [[] for _ in range(p.n_tiles)]
        for _ in range(pats):
            for beat in range(beats + 1):
                for tile in range(p.n_tiles):
                    if (strobe_mask >> tile) & 1:
                        if beat < beats:
                            value = data(tile, len(streams[tile])) & p.lanes
                            streams[tile].append(value)
                            self.put(clock, tile, WPC_SHIFT, value)
                        else:
                            self.put(clock, tile, WPC_CAPTURE)
                    clock += 1
                clock += gap
        return clock, streams

    def random_slots(self, start, count, pool, data, gap_max=3, extras=False):
        """`count` shift slots in random tile order from `start`, with 0 to
        gap_max idle clocks between (never the same tile in consecutive
        clocks); with extras, capture and update strobes in the idle clocks.
        Returns the clock after the last slot and the data per tile."""
        p = self.p
        clock = start
        streams = [[] for _ in range(p.n_tiles)]
        prev = None
        for _ in range(count):
            choices = [t for t in pool if t != prev]
            if not choices:
                # One tile only: it may not shift in consecutive clocks.
                clock += 1
                choices = pool
            tile = self.rng.choice(choices)
            value = data(tile, len(streams[tile])) & p.lanes
            streams[tile].append(value)
            self.put(clock, tile, WPC_SHIFT, value)
            gap = self.rng.randint(0, gap_max)
            for idle in range(gap):
                if extras and self.rng.random() < 0.4:
                    other = self.rng.randrange(p.n_tiles)
                    self.put(clock + 1 + idle, other,
                             self.rng.choice((WPC_CAPTURE, WPC_UPDATE,
                                              WPC_SHIFT | WPC_CAPTURE)))
            prev = tile if gap == 0 else None
            clock += 1 + gap
        return clock, streams

    def run_until(self, clock, ops=None, density=0.3):
        """Idle or random window and status reads until `clock`."""
        while self.clock < clock:
            if ops and self.rng.random() < density:
                self.rng.choice(ops)()
            else:
                self.tick()

    def random_window_op(self):
        """SIG_INDEX write and SIG_VALUE read (stalled one clock), or a
        STATUS read."""
        choice = self.rng.random()
        if choice < 0.5:
            self.wr("SIG_INDEX", self.rng.randrange(self.p.n_tiles))
            self.rd("SIG_VALUE")
        elif choice < 0.8:
            self.rd("SIG_VALUE")
        else:
            self.rd("STATUS")

    # -- software sequences -----------------------------------------------------
    def program(self, seed=None, mask=None, lanes=None, count=0, mode=0,
                golden=None):
        if seed is not None:
            self.wr("SEED", seed)
        if mask is not None:
            self.wr("TILE_MASK0", mask & 0xFFFFFFFF)
            self.wr("TILE_MASK1", mask >> 32)
        if lanes is not None:
            self.wr("LANE_MASK", lanes)
        self.wr("SHIFT_COUNT", count)
        self.wr("MODE", mode)
        if golden is not None:
            self.wr("GOLDEN", golden)

    def arm(self):
        edge = self.wr("CTRL", CTRL_ARM)
        return edge

    def wait_idle(self, limit=100000, poll=True):
        """Until the model is idle with no pulse; STATUS polled now and
        then, as software would."""
        waited = 0
        while self.model.busy() or self.model.pulse is not None:
            if poll and self.rng.random() < 0.1:
                self.rd("STATUS")
            else:
                self.tick()
            waited += 1
            if waited > limit:
                sys.exit("model did not become idle")
        self.idle(2)

    def check_sigs(self, expected=None, tiles=None):
        """Every tile's SIG_VALUE, back to back after its SIG_INDEX write,
        and the indices at and above N_TILES."""
        p = self.p
        for tile in (tiles if tiles is not None else range(p.n_tiles)):
            self.wr("SIG_INDEX", tile)
            want = None if expected is None else expected[tile]
            self.rd("SIG_VALUE", expect=want)

    def results(self, note="results"):
        self.note(note)
        for name in ("STATUS", "ERROR", "ACTIVE_MAP0", "ACTIVE_MAP1",
                     "SLOT_COUNT", "FAIL_MAP0", "FAIL_MAP1", "OUTLIER_MAP0",
                     "OUTLIER_MAP1", "MAJ_VALUE", "VOTE", "IRQ_STATUS"):
            self.rd(name)

    def expect_state(self, sigs=None, fail=None, outliers=None, maj=None,
                     majority=None, slots=None):
        """Cross-check the model against the functional definitions."""
        m = self.model
        problems = []
        if sigs is not None:
            for tile, sig in enumerate(sigs):
                if sig is not None and m.entry(tile) != sig:
                    problems.append(f"tile {tile} sig 0x{m.entry(tile):X} != 0x{sig:X}")
        if fail is not None and m.fail_map != fail:
            problems.append(f"fail map 0x{m.fail_map:X} != 0x{fail:X}")
        if outliers is not None and m.outlier_map != outliers:
            problems.append(f"outliers 0x{m.outlier_map:X} != 0x{outliers:X}")
        if maj is not None and m.maj_value != maj:
            problems.append(f"maj 0x{m.maj_value:X} != 0x{maj:X}")
        if majority is not None and m.majority != majority:
            problems.append(f"majority {m.majority} != {majority}")
        if slots is not None and m.slot_count != slots:
            problems.append(f"slot count {m.slot_count} != {slots}")
        if problems:
            sys.exit("model self-check: " + "; ".join(problems)
                     + f" (step {self.steps[-1]})")

    def reset(self, clocks=2):
        """rst_n low 1 ns after an edge for `clocks` clocks, then four idle
        clocks for the synchroniser."""
        self.note(f"rst_n low for {clocks} clocks")
        self.rst_n = 0
        self.read_checks.clear()
        self.idle(clocks)
        self.rst_n = 1
        self.idle(4)

    def start(self):
        self.idle(3)
        self.rst_n = 1
        self.idle(4)

    # -- output files -----------------------------------------------------------
    def write(self, out_dir):
        p = self.p
        stim_bits = p.n_tiles * p.tam_w + 3 * p.n_tiles + 48
        digits = ceil_div(stim_bits, 4)
        with open(os.path.join(out_dir, "stim.hex"), "w") as out:
            out.write("\n".join(f"{w:0{digits}x}" for w in self.stim) + "\n")
        with open(os.path.join(out_dir, "exp.hex"), "w") as out:
            out.write("\n".join(f"{w:024x}" for w in self.exp) + "\n")
        with open(os.path.join(out_dir, "meta.hex"), "w") as out:
            out.write(f"{len(self.stim):08x}\n{p.config_word:08x}\n"
                      f"{self.reads_checked:08x}\n{self.compacted:08x}\n"
                      f"{1 if self.x_wpo else 0:08x}\n")
        if self.x_wpo:
            digits = ceil_div(p.n_tiles * p.tam_w, 4)
            with open(os.path.join(out_dir, "xmask.hex"), "w") as out:
                out.write("\n".join(f"{w:0{digits}x}" for w in self.xmask) + "\n")
        with open(os.path.join(out_dir, "steps.txt"), "w") as out:
            for index, text in enumerate(self.steps):
                out.write(f"{index:5d} {text}\n")


def random_data(bench):
    rng = bench.rng
    return lambda tile, index: rng.getrandbits(8)


def expected_sigs(bench, seed, lanes, streams, active):
    """Signature of every tile from the slots scheduled for it: compacted
    for active tiles, the seed for the others."""
    p = bench.p
    sigs = []
    for tile in range(p.n_tiles):
        if (active >> tile) & 1:
            sigs.append(compact(seed, [d & lanes for d in streams[tile]], p.sig_w))
        else:
            sigs.append(seed)
    return sigs


def analysis_expect(bench, sigs, active, golden):
    fail = 0
    for tile, sig in enumerate(sigs):
        if (active >> tile) & 1 and sig != golden:
            fail |= 1 << tile
    maj, _, _, outliers, majority = vote(sigs, active)
    return fail, outliers, maj, majority


def pick_mask(bench):
    p, rng = bench.p, bench.rng
    choice = rng.random()
    if choice < 0.25:
        return p.all_tiles
    if choice < 0.4:
        return 1 << rng.randrange(p.n_tiles)
    if choice < 0.5:
        return 1 << (p.n_tiles - 1)
    return rng.getrandbits(p.n_tiles) | (1 << rng.randrange(p.n_tiles))


def pick_lanes(bench):
    p, rng = bench.p, bench.rng
    choice = rng.random()
    if choice < 0.4:
        return p.lanes
    if choice < 0.6:
        return 1 << rng.randrange(p.tam_w)
    if choice < 0.7:
        return 0
    return rng.getrandbits(p.tam_w)


def popcount(value):
    return bin(value).count("1")


def compaction_round(b, note, style, mask=None, lanes=None, seed=None,
                     count_end=None, auto=None, analyse=None, strobe_all=None,
                     beats=None, pats=None, window=0.3, golden=None,
                     gap_max=3):
    """ARM, a slot stream, STOP or count end, then every signature, the
    results and optionally the analyses, each against the model and the
    functional definitions."""
    p, rng = b.p, b.rng
    mask = pick_mask(b) if mask is None else mask
    lanes = pick_lanes(b) if lanes is None else lanes
    seed = rng.getrandbits(p.sig_w) if seed is None else seed
    count_end = (rng.random() < 0.5) if count_end is None else count_end
    auto = (rng.random() < 0.5) if auto is None else auto
    analyse = (rng.random() < 0.5) if analyse is None else analyse
    strobe_all = (rng.random() < 0.5) if strobe_all is None else strobe_all
    b.note(f"{note}: {style} slots, mask 0x{mask:X}, lanes 0x{lanes:X}, "
           f"seed 0x{seed:X}, count end {count_end}, auto {auto}")
    data = random_data(b)
    if style == "random":
        pool = list(range(p.n_tiles)) if strobe_all else \
            [t for t in range(p.n_tiles) if (mask >> t) & 1]
        slots = rng.randint(10, 8 * p.n_tiles)
    else:
        beats = rng.randint(1, 12) if beats is None else beats
        pats = rng.randint(1, 4) if pats is None else pats
        strobe_mask = p.all_tiles if strobe_all else mask
        slots = pats * beats * popcount(strobe_mask & mask)
    count = slots if count_end and style != "random" else 0
    if count_end and style == "random":
        # The count of compacted slots is known once the slots are drawn.
        count = -1
    if golden is None:
        golden = rng.getrandbits(p.sig_w)
    b.program(seed=seed, mask=mask, lanes=lanes, count=max(count, 0),
              mode=MODE_AUTO if auto else 0, golden=golden)
    if count == -1:
        start = b.clock + 6
        end, streams = b.random_slots(start, slots, pool, data, gap_max, extras=True)
        count = sum(len(streams[t]) for t in range(p.n_tiles) if (mask >> t) & 1)
        b.wr("SHIFT_COUNT", count)
        e0 = b.arm()
        if start < e0 + 2 - p.latency:
            sys.exit("slots before the first sample edge")
    else:
        e0 = b.arm()
        start = max(b.clock, e0 + 2 - p.latency) + rng.randint(0, 2)
        if style == "random":
            end, streams = b.random_slots(start, slots, pool, data, gap_max,
                                          extras=True)
        else:
            gap = rng.choice((0, 0, 1, 3)) if style == "rr_gap" else 0
            end, streams = b.round_robin(start, beats, pats, strobe_mask, data, gap)
    compacted = sum(len(streams[t]) for t in range(p.n_tiles) if (mask >> t) & 1)
    b.run_until(end + p.latency + 1, ops=[b.random_window_op], density=window)
    if count == 0 or compacted == 0:
        b.wr("CTRL", CTRL_STOP)
    b.wait_idle()
    sigs = expected_sigs(b, seed, lanes, streams, mask)
    b.expect_state(sigs=sigs, slots=compacted)
    if auto:
        fail, outliers, maj, majority = analysis_expect(b, sigs, mask, golden)
        b.expect_state(fail=fail, outliers=outliers, maj=maj, majority=majority)
    b.check_sigs(sigs)
    b.results(f"{note}: results")
    if analyse:
        golden = rng.choice([sigs[t] for t in range(p.n_tiles) if (mask >> t) & 1]
                            + [rng.getrandbits(p.sig_w)])
        b.note(f"{note}: ANALYSE, GOLDEN 0x{golden:X}")
        b.wr("GOLDEN", golden)
        b.wr("CTRL", CTRL_ANALYSE)
        b.wait_idle()
        fail, outliers, maj, majority = analysis_expect(b, sigs, mask, golden)
        b.expect_state(fail=fail, outliers=outliers, maj=maj, majority=majority)
        b.results(f"{note}: analysis results")
    return sigs, mask


def unit_sig(b):
    """Signatures against the model: random WPO streams, random slot order
    and the beat protocol, lane and tile masks, window reads while armed."""
    b.start()
    b.rd_all("reset values")
    rounds = b.case.get("rounds", 12)
    styles = ("random", "rr", "rr_gap")
    for index in range(rounds):
        compaction_round(b, f"round {index}", styles[index % 3])
    # Every lane alone and all lanes off, all tiles.
    for lane in range(b.p.tam_w):
        compaction_round(b, f"lane {lane} alone", "rr", mask=b.p.all_tiles,
                         lanes=1 << lane, analyse=False, beats=3, pats=1)
    compaction_round(b, "no lane", "rr", lanes=0, analyse=False, beats=2, pats=1)
    compaction_round(b, "seed 0, all lanes", "random", seed=0, lanes=b.p.lanes)
    compaction_round(b, "seed all ones", "rr", seed=b.p.sig_mask, lanes=b.p.lanes)


def unit_rmw(b):
    """One compaction a clock: the beat protocol with no idle clock, a tile
    every N_TILES clocks, window reads throughout; then tiles every second
    and third clock (the closest the compaction rule allows)."""
    p, rng = b.p, b.rng
    b.start()
    for index in range(b.case.get("rounds", 6)):
        compaction_round(b, f"dense round {index}", "rr", mask=p.all_tiles,
                         lanes=p.lanes, count_end=True, auto=True,
                         beats=rng.randint(8, 40), pats=rng.randint(2, 8),
                         window=0.6)
    for period in (2, 3):
        seed = rng.getrandbits(p.sig_w)
        b.note(f"tiles in turn every {period} clocks")
        b.program(seed=seed, mask=p.all_tiles, lanes=p.lanes, count=0)
        e0 = b.arm()
        start = max(b.clock, e0 + 2 - p.latency)
        streams = [[] for _ in range(p.n_tiles)]
        clock = start
        for index in range(40 * period):
            tile = index % period
            value = rng.getrandbits(p.tam_w)
            streams[tile].append(value)
            b.put(clock, tile, WPC_SHIFT, value)
            clock += 1
        b.run_until(clock + p.latency + 1, ops=[b.random_window_op], density=0.5)
        b.wr("CTRL", CTRL_STOP)
        b.wait_idle()
        sigs = expected_sigs(b, seed, p.lanes, streams, p.all_tiles)
        b.expect_state(sigs=sigs, slots=40 * period)
        b.check_sigs(sigs)
        b.results(f"every {period} clocks: results")
    for index in range(3):
        compaction_round(b, f"random order, no idle clock ({index})", "random",
                         mask=p.all_tiles, lanes=p.lanes, strobe_all=True,
                         gap_max=0, window=0.5)


def grouped_round(b, note, groups, active, golden_of=None, auto=False,
                  beats=4, pats=2, reanalyse=True):
    """Signatures by group: tiles in one group see the same stream. Then the
    analyses; golden_of picks GOLDEN from the signatures."""
    p, rng = b.p, b.rng
    streams_of = {}
    slots = beats * pats
    for group in set(groups):
        streams_of[group] = [rng.getrandbits(p.tam_w) for _ in range(slots)]
    seed = rng.getrandbits(p.sig_w)
    sig_of = {group: compact(seed, stream, p.sig_w) for group, stream in streams_of.items()}
    sigs = [sig_of[groups[t]] for t in range(p.n_tiles)]
    golden = golden_of(sigs) if golden_of else rng.getrandbits(p.sig_w)
    b.note(f"{note}: active 0x{active:X}, groups {groups}")
    count = slots * popcount(active)
    b.program(seed=seed, mask=active, lanes=p.lanes, count=count,
              mode=MODE_AUTO if auto else 0, golden=golden)
    e0 = b.arm()
    start = max(b.clock, e0 + 2 - p.latency)
    end, streams = b.round_robin(start, beats, pats, p.all_tiles,
                                 lambda tile, index: streams_of[groups[tile]][index])
    b.run_until(end + p.latency + 1, ops=[b.random_window_op], density=0.2)
    if not auto:
        b.wait_idle()
        b.wr("CTRL", CTRL_ANALYSE)
    b.wait_idle()
    real = [sigs[t] if (active >> t) & 1 else seed for t in range(p.n_tiles)]
    fail, outliers, maj, majority = analysis_expect(b, real, active, golden)
    b.expect_state(sigs=real, fail=fail, outliers=outliers, maj=maj, majority=majority)
    b.results(f"{note}: analysis (majority {majority}, outliers 0x{outliers:X})")
    b.check_sigs(real, tiles=range(min(p.n_tiles, 6)))
    if reanalyse:
        golden = rng.choice(real + [rng.getrandbits(p.sig_w)])
        b.note(f"{note}: second ANALYSE, GOLDEN 0x{golden:X}, GOLDEN rewritten "
               "during the sweep")
        b.wr("GOLDEN", golden)
        b.wr("CTRL", CTRL_ANALYSE)
        b.idle(3)
        b.wr("GOLDEN", rng.getrandbits(p.sig_w))
        b.wait_idle()
        fail, outliers, maj, majority = analysis_expect(b, real, active, golden)
        b.expect_state(fail=fail, outliers=outliers, maj=maj, majority=majority)
        b.results(f"{note}: second analysis")
    return majority


def unit_vote(b):
    """Golden compare and majority vote: 0, 1, several, half and half plus
    one outliers (alike and all different), no majority, one active tile,
    the chapter's examples, inactive tiles that differ."""
    p, rng = b.p, b.rng
    n_tiles = p.n_tiles
    b.start()
    full = p.all_tiles

    def outlier_groups(active, count, alike):
        tiles = [t for t in range(n_tiles) if (active >> t) & 1]
        chosen = rng.sample(tiles, count)
        groups = []
        for tile in range(n_tiles):
            if not (active >> tile) & 1:
                groups.append(100 + tile)
            elif tile in chosen:
                groups.append(1 if alike else 200 + tile)
            else:
                groups.append(0)
        return groups

    def good(sigs_groups):
        return lambda sigs: sigs[sigs_groups.index(0)] if 0 in sigs_groups else 0

    masks = [full, rng.getrandbits(n_tiles) | 0b111]
    for active in masks:
        count_active = popcount(active)
        plans = [(0, True), (1, True), (max(2, (count_active - 1) // 2), False),
                 (max(2, (count_active - 1) // 2), True),
                 (count_active // 2, True), (count_active // 2, False),
                 (count_active // 2 + 1, True), (count_active // 2 + 1, False)]
        for count, alike in plans:
            if count > count_active:
                continue
            groups = outlier_groups(active, count, alike)
            grouped_round(b, f"{count} outliers ({'alike' if alike else 'all different'})",
                          groups, active, golden_of=good(groups),
                          auto=rng.random() < 0.5)
    all_diff = [300 + t for t in range(n_tiles)]
    grouped_round(b, "every signature different", all_diff, full)
    two = 0b11 << rng.randrange(n_tiles - 1)
    grouped_round(b, "two active tiles that differ", all_diff, two, auto=True)
    one = 1 << rng.randrange(n_tiles)
    grouped_round(b, "one active tile", all_diff, one,
                  golden_of=lambda sigs: sigs[one.bit_length() - 1])
    same = [0] * n_tiles
    grouped_round(b, "all alike, GOLDEN equal", same, full, golden_of=lambda s: s[0])
    inactive_diff = [0 if t % 2 == 0 else 400 + t for t in range(n_tiles)]
    evens = sum(1 << t for t in range(0, n_tiles, 2))
    grouped_round(b, "even tiles alike, odd (inactive) tiles all different",
                  inactive_diff, evens, golden_of=lambda s: s[0])
    if n_tiles >= 5:
        groups = [0, 1, 0, 2, 0] + [500 + t for t in range(5, n_tiles)]
        grouped_round(b, "chapter example A, B, A, C, A", groups, 0x1F,
                      golden_of=lambda s: s[0])
    groups = [0, 1, 2, 0] + [600 + t for t in range(4, n_tiles)]
    grouped_round(b, "chapter example A, B, C, A", groups, 0xF,
                  golden_of=lambda s: s[0])


def unit_sweep(b):
    """The sweeps clock by clock: FAIL_MAP0, OUTLIER_MAP0, MAJ_VALUE, VOTE
    and STATUS read in every clock of the analyses, after ANALYSE and after
    a count end with AUTO_ANALYSE."""
    p, rng = b.p, b.rng
    b.start()
    names = ("FAIL_MAP0", "OUTLIER_MAP0", "MAJ_VALUE", "VOTE", "STATUS",
             "FAIL_MAP1", "OUTLIER_MAP1", "SIG_VALUE")
    for index in range(b.case.get("rounds", 4)):
        active = p.all_tiles if index % 2 == 0 else (rng.getrandbits(p.n_tiles) | 1)
        groups = [rng.choice((0, 0, 0, 1, 2 + t)) for t in range(p.n_tiles)]
        auto = index % 2 == 1
        seed = rng.getrandbits(p.sig_w)
        beats, pats = 3, 1
        streams_of = {g: [rng.getrandbits(p.tam_w) for _ in range(beats * pats)]
                      for g in set(groups)}
        golden = compact(seed, streams_of[groups[0]], p.sig_w)
        b.note(f"sweep {index}: active 0x{active:X}, auto {auto}")
        b.program(seed=seed, mask=active, lanes=p.lanes,
                  count=beats * pats * popcount(active),
                  mode=MODE_AUTO if auto else 0, golden=golden)
        e0 = b.arm()
        start = max(b.clock, e0 + 2 - p.latency)
        end, _ = b.round_robin(start, beats, pats, active,
                               lambda tile, i: streams_of[groups[tile]][i])
        if not auto:
            b.run_until(end + p.latency + 1)
            b.wait_idle(poll=False)
            b.wr("CTRL", CTRL_ANALYSE)
        turn = 0
        limit = b.clock + 4 * p.n_tiles + 200
        while (b.model.busy() or b.model.pulse) and b.clock < limit:
            if turn % 11 == 10:
                b.wr("SIG_INDEX", rng.randrange(p.n_tiles))
            b.rd(names[turn % len(names)])
            turn += 1
        for _ in range(len(names)):
            b.rd(names[turn % len(names)])
            turn += 1
        b.idle(2)


def unit_count(b):
    """Compaction boundaries: the first sample edge after ARM, the stop
    edge, the count end, a STOP at the count end's edge, SHIFT_COUNT 1,
    counts beyond the slots, configuration written while armed."""
    p, rng = b.p, b.rng
    lat = p.latency
    b.start()
    n_tiles = p.n_tiles
    seed = rng.getrandbits(p.sig_w)

    def finish(note, streams, mask, slots, lanes=None):
        b.wait_idle()
        lanes = p.lanes if lanes is None else lanes
        sigs = expected_sigs(b, seed, lanes, streams, mask)
        b.expect_state(sigs=sigs, slots=slots)
        b.check_sigs(sigs)
        b.results(note)

    # First sample edge: A = E0 + 1 not compacted, A = E0 + 2 compacted.
    b.note("ARM boundary: sample edges E0 + 1, E0 + 2, E0 + 3")
    b.program(seed=seed, mask=p.all_tiles, lanes=p.lanes, count=0)
    e0 = b.clock + 5
    streams = [[] for _ in range(n_tiles)]
    for offset, tile in ((1, 0), (2, 1), (3, 2)):
        value = rng.getrandbits(p.tam_w)
        if offset >= 2:
            streams[tile].append(value)
        b.put(e0 + offset - lat, tile, WPC_SHIFT, value)
    b.idle(e0 - b.clock)
    if b.arm() != e0:
        sys.exit("ARM not at the planned edge")
    b.idle(6)
    b.wr("CTRL", CTRL_STOP)
    finish("ARM boundary results", streams, p.all_tiles, 2)

    # Stop edge X = Es + 1: A = X - 1 compacted, A = X and X + 1 not.
    b.note("STOP boundary: sample edges X - 1, X, X + 1")
    b.program(seed=seed, mask=p.all_tiles, lanes=p.lanes, count=0)
    b.arm()
    b.idle(4)
    es = b.clock + 6
    stop_x = es + 1
    streams = [[] for _ in range(n_tiles)]
    for offset, tile in ((-2, 3), (-1, 0), (0, 1), (1, 2)):
        value = rng.getrandbits(p.tam_w)
        if offset < 0:
            streams[tile].append(value)
        b.put(stop_x + offset - lat, tile, WPC_SHIFT, value)
    b.idle(es - b.clock)
    if b.wr("CTRL", CTRL_STOP) != es:
        sys.exit("STOP not at the planned edge")
    finish("STOP boundary results", streams, p.all_tiles, 2)

    # Count end: later slots are not compacted; BY_COUNT.
    for count in (1, 2, 7):
        b.note(f"count end at slot {count} of {count + 5}")
        b.program(seed=seed, mask=p.all_tiles, lanes=p.lanes, count=count)
        e0 = b.arm()
        start = max(b.clock, e0 + 2 - lat)
        streams = [[] for _ in range(n_tiles)]
        clock = start
        for index in range(count + 5):
            tile = index % n_tiles
            value = rng.getrandbits(p.tam_w)
            if index < count:
                streams[tile].append(value)
            b.put(clock, tile, WPC_SHIFT, value)
            clock += 1
        b.run_until(clock + lat + 2)
        finish(f"count {count} results", streams, p.all_tiles, count)

    # STOP taken at the count end's sample edge: the stop wins.
    for stop_offset in (0, -1, 1):
        count = 6
        b.note(f"STOP at the count end's sample edge {stop_offset:+d}")
        b.program(seed=seed, mask=p.all_tiles, lanes=p.lanes, count=count)
        b.arm()
        b.idle(3)
        es = b.clock + 12
        stop_x = es + 1
        # Slot index count - 1 (the count end) samples at stop_x - stop_offset.
        a_last = stop_x - stop_offset
        streams = [[] for _ in range(n_tiles)]
        compacted = 0
        for index in range(count + 2):
            sample = a_last - (count - 1) + index
            tile = index % n_tiles
            value = rng.getrandbits(p.tam_w)
            taken = sample < stop_x and index < count
            if taken:
                streams[tile].append(value)
                compacted += 1
            b.put(sample - lat, tile, WPC_SHIFT, value)
        b.idle(es - b.clock)
        if b.wr("CTRL", CTRL_STOP) != es:
            sys.exit("STOP not at the planned edge")
        finish(f"STOP {stop_offset:+d} from the count end: results", streams,
               p.all_tiles, compacted)

    # Count beyond the slots, then STOP; SHIFT_COUNT 0.
    for count in (0, 1000):
        b.note(f"SHIFT_COUNT {count}: the run ends by STOP")
        b.program(seed=seed, mask=p.all_tiles, lanes=p.lanes, count=count)
        e0 = b.arm()
        start = max(b.clock, e0 + 2 - lat)
        end, streams = b.round_robin(start, 3, 2, p.all_tiles, random_data(b))
        b.run_until(end + lat + 3)
        b.rd("STATUS")
        b.rd("SLOT_COUNT")
        b.wr("CTRL", CTRL_STOP)
        finish(f"SHIFT_COUNT {count}: results", streams, p.all_tiles,
               6 * n_tiles)

    # Configuration written while armed takes effect at the next ARM.
    b.note("SEED, masks, count and MODE written while armed")
    mask = rng.getrandbits(n_tiles) | 1
    b.program(seed=seed, mask=mask, lanes=p.lanes, count=0, mode=0)
    e0 = b.arm()
    b.program(seed=rng.getrandbits(p.sig_w), mask=p.all_tiles, lanes=0, count=3,
              mode=MODE_AUTO)
    start = max(b.clock, e0 + 2 - lat)
    end, streams = b.round_robin(start, 2, 2, p.all_tiles, random_data(b))
    b.run_until(end + lat + 2)
    b.wr("CTRL", CTRL_STOP)
    finish("written while armed: results", streams, mask,
           4 * popcount(mask))
    new_seed = b.model.seed_r
    b.note("the next ARM takes the new values (count 3, AUTO_ANALYSE, lanes 0)")
    b.arm()
    start = b.clock + 1
    end, streams = b.round_robin(start, 2, 1, p.all_tiles, random_data(b))
    b.run_until(end + lat + 2)
    b.wait_idle()
    sigs = expected_sigs(b, new_seed, 0, [s[:1] if t < 3 else [] for t, s in
                                           enumerate(streams)], p.all_tiles)
    b.expect_state(sigs=sigs, slots=3)
    b.check_sigs(sigs)
    b.results("new values: results")


def unit_regs(b):
    """Reset values, unmapped offsets, read-only writes, field widths and
    byte enables, W1C, interrupts, every refused command, CTRL with several
    bits, the window stall, SIG_INDEX at and above N_TILES."""
    p, rng = b.p, b.rng
    n_tiles = p.n_tiles
    b.start()
    b.note("reset values")
    reset_values = {"ID": ID_VALUE, "CONFIG": p.config_word, "LANE_MASK": p.lanes}
    for name in REG:
        b.rd(name, expect=reset_values.get(name, 0))
    b.note("unmapped offsets: ERR on read and write")
    for offset in range(0, 256, 4):
        if offset not in REG_NAME:
            b.access(0, offset)
            b.access(1, offset, rng.getrandbits(32))
    b.rd_all("after the unmapped accesses")
    b.note("read-only registers ignore writes")
    for name in RO_REGS + ("CTRL",):
        if name == "CTRL":
            continue
        b.wr(name, rng.getrandbits(32))
        b.rd(name, expect=reset_values.get(name, 0))
    b.note("read-write fields: all ones, random, byte enables")
    rw = ("SEED", "GOLDEN", "SHIFT_COUNT", "MODE", "TILE_MASK0", "TILE_MASK1",
          "LANE_MASK", "IRQ_EN", "SIG_INDEX")
    widths = {"SEED": p.sig_mask, "GOLDEN": p.sig_mask, "SHIFT_COUNT": 0xFFFFFFFF,
              "MODE": 1, "TILE_MASK0": p.all_tiles & 0xFFFFFFFF,
              "TILE_MASK1": p.all_tiles >> 32, "LANE_MASK": p.lanes,
              "IRQ_EN": 7, "SIG_INDEX": 0x3F}
    for name in rw:
        b.wr(name, 0xFFFFFFFF)
        b.rd(name, expect=widths[name])
        b.wr(name, 0)
        b.rd(name, expect=0)
        for sel in range(16):
            value = rng.getrandbits(32)
            b.wr(name, value, sel=sel)
            b.rd(name)
    b.wr("IRQ_EN", 0)
    b.rd_all("after the field checks")

    b.note("ANALYSE with no ARM since reset: ANALYSE_EMPTY")
    b.wr("CTRL", CTRL_ANALYSE)
    b.idle(3)
    b.rd("ERROR", expect=ERR_ANALYSE_EMPTY)
    b.rd("STATUS", expect=0)
    b.note("ARM with TILE_MASK 0 (and with bits only above N_TILES): ARM_EMPTY")
    b.wr("TILE_MASK0", 0)
    b.wr("TILE_MASK1", 0)
    if n_tiles < 32:
        b.wr("TILE_MASK0", 0xFFFFFFFF << n_tiles)
    elif n_tiles < 64:
        b.wr("TILE_MASK1", 0xFFFFFFFF << (n_tiles - 32))
    b.wr("CTRL", CTRL_ARM)
    b.idle(3)
    b.rd("ERROR", expect=ERR_ANALYSE_EMPTY | ERR_ARM_EMPTY)
    b.rd("STATUS", expect=0)
    b.rd("ACTIVE_MAP0", expect=0)
    b.note("W1C: without byte 0, with other bits, one bit at a time")
    b.wr("ERROR", ERR_ALL, sel=0xE)
    b.rd("ERROR", expect=ERR_ANALYSE_EMPTY | ERR_ARM_EMPTY)
    b.wr("ERROR", 0xFFFFFF00 | ERR_ARM_EMPTY)
    b.rd("ERROR", expect=ERR_ANALYSE_EMPTY)
    b.wr("IRQ_EN", IRQ_ERROR)
    b.idle(2)
    b.wr("ERROR", ERR_ANALYSE_EMPTY)
    b.rd("ERROR", expect=0)
    b.idle(2)

    def short_compaction(mask=None, auto=0):
        mask = p.all_tiles if mask is None else mask
        b.program(seed=rng.getrandbits(p.sig_w), mask=mask, lanes=p.lanes,
                  count=0, mode=auto)
        e0 = b.arm()
        start = max(b.clock, e0 + 2 - p.latency)
        end, _ = b.round_robin(start, 2, 1, p.all_tiles, random_data(b))
        return e0, end

    b.note("ARM in the start-pulse clock, ANALYSE in it, then in ARMED")
    b.program(seed=1, mask=p.all_tiles, lanes=p.lanes, count=0)
    b.wr("CTRL", CTRL_ARM)
    b.wr("CTRL", CTRL_ARM)
    b.idle(3)
    b.rd("ERROR", expect=ERR_ARM_BUSY)
    b.wr("CTRL", CTRL_ANALYSE)
    b.idle(3)
    b.rd("ERROR", expect=ERR_ARM_BUSY | ERR_ANALYSE_BUSY)
    b.wr("ERROR", ERR_ALL)
    b.wr("CTRL", CTRL_ARM)
    b.idle(3)
    b.rd("ERROR", expect=ERR_ARM_BUSY)
    b.rd("STATUS", expect=ST_BUSY | ST_ARMED)
    b.note("STOP, then ARM or ANALYSE in each drain clock and the first idle one")
    for delay in range(4):
        for command in (CTRL_ARM, CTRL_ANALYSE):
            if b.model.state != ARMED:
                b.arm()
                b.idle(3)
            b.wr("ERROR", ERR_ALL)
            b.idle(2)
            b.wr("CTRL", CTRL_STOP)
            b.idle(delay)
            b.wr("CTRL", command)
            b.idle(4)
            b.rd("ERROR")
            b.rd("STATUS")
            if b.model.state == ARMED:
                b.wr("CTRL", CTRL_STOP)
            b.wait_idle()
    b.note("ANALYSE, then ARM, ANALYSE and STOP while analysing")
    b.wr("ERROR", ERR_ALL)
    b.wr("CTRL", CTRL_ANALYSE)
    b.wr("CTRL", CTRL_ANALYSE)
    b.idle(2)
    b.wr("CTRL", CTRL_ARM)
    b.idle(2)
    b.wr("CTRL", CTRL_STOP)
    b.idle(2)
    b.rd("STATUS")
    b.wait_idle()
    b.rd("ERROR", expect=ERR_ANALYSE_BUSY | ERR_ARM_BUSY)
    b.note("STOP while idle: nothing")
    b.wr("CTRL", CTRL_STOP)
    b.idle(3)
    b.rd("STATUS")
    b.note("CTRL with several bits: ARM and ANALYSE while idle arms")
    b.wr("ERROR", ERR_ALL)
    b.wr("CTRL", CTRL_ARM | CTRL_ANALYSE)
    b.idle(3)
    b.rd("STATUS", expect=ST_BUSY | ST_ARMED)
    b.note("CTRL with several bits: STOP with ARM, with ANALYSE, while armed")
    b.wr("CTRL", CTRL_STOP | CTRL_ARM)
    b.wait_idle()
    b.rd("ERROR", expect=0)
    b.wr("CTRL", CTRL_ARM)
    b.idle(3)
    b.wr("CTRL", CTRL_STOP | CTRL_ANALYSE | CTRL_ARM)
    b.wait_idle()
    b.rd("ERROR", expect=0)
    b.rd("STATUS", expect=ST_COMPACT_END)
    b.note("CTRL without byte 0: no command")
    b.wr("CTRL", CTRL_ARM, sel=0xE)
    b.idle(3)
    b.rd("STATUS", expect=ST_COMPACT_END)

    b.note("interrupts: each cause with and without its enable")
    for enable in range(8):
        b.wr("IRQ_EN", enable)
        b.wr("ERROR", ERR_ALL)
        b.wr("IRQ_STATUS", IRQ_DONE | IRQ_ANALYSED)
        b.idle(2)
        _, end = short_compaction(auto=MODE_AUTO if enable & 1 else 0)
        b.run_until(end + p.latency + 2)
        b.wr("CTRL", CTRL_STOP)
        b.wait_idle()
        b.rd("IRQ_STATUS")
        b.wr("IRQ_STATUS", IRQ_ERROR)
        b.rd("IRQ_STATUS")
        b.wr("IRQ_STATUS", IRQ_DONE)
        b.rd("IRQ_STATUS")
        b.wr("CTRL", CTRL_ANALYSE)
        b.wait_idle()
        b.rd("IRQ_STATUS")
        b.wr("IRQ_STATUS", IRQ_ANALYSED, sel=0xE)
        b.rd("IRQ_STATUS")
        b.wr("IRQ_STATUS", IRQ_ANALYSED)
        b.rd("IRQ_STATUS")
        b.wr("CTRL", CTRL_ARM)
        b.wr("CTRL", CTRL_ARM)
        b.idle(4)
        b.rd("IRQ_STATUS")
        b.wr("CTRL", CTRL_STOP)
        b.wait_idle()
        b.wr("ERROR", ERR_ARM_BUSY)
        b.idle(2)
        b.rd("IRQ_STATUS")
    b.note("IRQ_STATUS W1C one edge before, at and after the edges that set "
           "DONE and ANALYSED: the event wins at its edge")
    b.wr("IRQ_EN", IRQ_DONE | IRQ_ANALYSED)
    for offset in (-1, 0, 1):
        _, end = short_compaction()
        b.run_until(end + p.latency + 2)
        b.wr("IRQ_STATUS", IRQ_DONE | IRQ_ANALYSED)
        b.wr("CTRL", CTRL_STOP)
        # X = Es + 1, DONE set at X + 2.
        b.idle(2 + offset)
        b.wr("IRQ_STATUS", IRQ_DONE)
        b.rd("IRQ_STATUS")
        b.wait_idle()
        b.wr("CTRL", CTRL_ANALYSE)
        # S = Ea + 1, ANALYSED set at S + 2 N_TILES + 1.
        b.idle(2 * n_tiles + 1 + offset)
        b.wr("IRQ_STATUS", IRQ_ANALYSED)
        b.rd("IRQ_STATUS")
        b.wait_idle()
        b.rd("IRQ_STATUS")
    b.wr("IRQ_EN", 0)
    b.wr("IRQ_STATUS", IRQ_DONE | IRQ_ANALYSED)

    b.note("window: SIG_INDEX stall, back-to-back writes and reads, indices "
           "at and above N_TILES")
    _, end = short_compaction()
    b.run_until(end + p.latency + 2)
    b.wr("CTRL", CTRL_STOP)
    b.wait_idle()
    for index in list(range(n_tiles)) + [n_tiles, 63, n_tiles + 1 if n_tiles < 63 else 62]:
        b.wr("SIG_INDEX", index)
        b.rd("SIG_VALUE")
        b.rd("SIG_VALUE")
    b.wr("SIG_INDEX", 1)
    b.wr("SIG_INDEX", 2)
    b.wr("SIG_INDEX", 0)
    b.idle(1)
    b.rd("SIG_VALUE")
    b.wr("SIG_INDEX", 3)
    b.rd("SIG_INDEX")
    b.rd("SIG_VALUE")
    b.idle(2)
    b.rd_all("at the end")


def unit_strobe(b):
    """The compaction rule on a broken TAM: two shift slots in a clock, the
    same tile in consecutive clocks, shift with capture or update, strobes
    while not armed and at the stop edge."""
    p, rng = b.p, b.rng
    lat = p.latency
    n_tiles = p.n_tiles
    b.start()
    seed = rng.getrandbits(p.sig_w)
    active = p.all_tiles & ~(1 << (n_tiles - 1))
    inactive = n_tiles - 1

    def arm_and(note, plan, expect_error, slots):
        """plan: [(clock offset, tile, strobe, compacted)] from the first
        sample edge's strobe clock."""
        b.note(note)
        b.wr("ERROR", ERR_ALL)
        b.program(seed=seed, mask=active, lanes=p.lanes, count=0)
        e0 = b.arm()
        start = max(b.clock, e0 + 2 - lat) + 1
        streams = [[] for _ in range(n_tiles)]
        for offset, tile, strobe, taken in plan:
            value = rng.getrandbits(p.tam_w)
            b.put(start + offset, tile, strobe, value)
            if taken:
                streams[tile].append(value)
        last = max(offset for offset, _, _, _ in plan)
        b.idle(start + last + lat + 6 - b.clock)
        b.rd("ERROR", expect=ERR_STROBE if expect_error else 0)
        b.wr("CTRL", CTRL_STOP)
        b.wait_idle()
        sigs = expected_sigs(b, seed, p.lanes, streams, active)
        b.expect_state(sigs=sigs, slots=slots)
        b.check_sigs(sigs)
        b.results(f"{note}: results")

    sh, cap, upd = WPC_SHIFT, WPC_CAPTURE, WPC_UPDATE
    arm_and("two active tiles shift in one clock",
            [(0, 0, sh, True), (2, 1, sh, False), (2, 2, sh, False), (4, 1, sh, True)],
            True, 2)
    arm_and("an active and an inactive tile shift in one clock",
            [(0, 0, sh, True), (2, 1, sh, False), (2, inactive, sh, False),
             (4, 2, sh, True)], True, 2)
    arm_and("one tile in consecutive clocks (three in a row)",
            [(0, 1, sh, True), (1, 1, sh, False), (2, 1, sh, False), (4, 1, sh, True)],
            True, 2)
    arm_and("a lone slot after a clock of two slots is compacted",
            [(0, 0, sh, False), (0, 1, sh, False), (1, 0, sh, True), (3, 1, sh, True)],
            True, 2)
    arm_and("a lone slot of either tile after a clock of two slots is compacted",
            [(0, 0, sh, False), (0, 1, sh, False), (1, 1, sh, True), (3, 1, sh, False),
             (3, 2, sh, False), (4, 2, sh, True), (6, 0, sh, True)], True, 3)
    arm_and("shift with capture is a capture; shift with update is a shift",
            [(0, 0, sh | cap, False), (2, 1, sh | upd, True),
             (4, 2, sh | cap | upd, False), (6, 0, sh, True)], False, 2)
    arm_and("capture or update of another tile beside a shift slot",
            [(0, 0, sh, True), (0, 1, cap, False), (2, 2, sh, True), (2, 3, upd, False),
             (4, 1, sh, True), (4, inactive, cap, False)], False, 3)
    arm_and("capture of the same tile in the next clock, then its shift",
            [(0, 0, sh, True), (1, 0, cap, False), (2, 0, sh, True)], False, 2)

    b.note("one tile sampled at E0 + 1 (not armed) and E0 + 2: a rule break")
    b.wr("ERROR", ERR_ALL)
    b.program(seed=seed, mask=active, lanes=p.lanes, count=0)
    e0 = b.clock + 5
    b.put(e0 + 1 - lat, 2, WPC_SHIFT, 7)
    b.put(e0 + 2 - lat, 2, WPC_SHIFT, 9)
    b.put(e0 + 4 - lat, 2, WPC_SHIFT, 11)
    b.idle(e0 - b.clock)
    if b.arm() != e0:
        sys.exit("ARM not at the planned edge")
    b.idle(lat + 8)
    b.rd("ERROR", expect=ERR_STROBE)
    b.wr("CTRL", CTRL_STOP)
    b.wait_idle()
    sigs = [seed] * n_tiles
    sigs[2] = compact(seed, [11], p.sig_w)
    b.expect_state(sigs=sigs, slots=1)
    b.check_sigs(sigs)

    b.note("rule breaks while not armed: no error")
    b.wr("ERROR", ERR_ALL)
    start = b.clock + 2
    b.put(start, 0, WPC_SHIFT, 1)
    b.put(start, 1, WPC_SHIFT, 2)
    b.put(start + 2, 2, WPC_SHIFT, 3)
    b.put(start + 3, 2, WPC_SHIFT, 3)
    b.idle(10)
    b.rd("ERROR", expect=0)

    b.note("rule break sampled at the stop edge X: no error; at X - 1: error")
    for offset, expect in ((0, 0), (-1, ERR_STROBE)):
        b.wr("ERROR", ERR_ALL)
        b.program(seed=seed, mask=active, lanes=p.lanes, count=0)
        b.arm()
        b.idle(3)
        es = b.clock + 5
        sample = es + 1 + offset
        b.put(sample - lat, 0, WPC_SHIFT, 5)
        b.put(sample - lat, 1, WPC_SHIFT, 6)
        b.idle(es - b.clock)
        if b.wr("CTRL", CTRL_STOP) != es:
            sys.exit("STOP not at the planned edge")
        b.idle(6)
        b.rd("ERROR", expect=expect)
        b.wait_idle()
    b.note("random traffic with rule breaks: the compaction goes on")
    compaction_round(b, "after the rule breaks", "rr", mask=active, lanes=p.lanes,
                     strobe_all=True)


def unit_reset(b):
    """rst_n low in the middle of a compaction (slots still arriving), in
    the start-pulse clock, in the drain, in each sweep, at the analysis end
    edge, with a read in flight and for one clock only; after each, every
    register at its reset value, every signature 0, the next compaction and
    analysis correct."""
    p, rng = b.p, b.rng
    n_tiles = p.n_tiles
    b.start()

    def after_reset(note):
        for name in REG:
            expect = {"ID": ID_VALUE, "CONFIG": p.config_word,
                      "LANE_MASK": p.lanes}.get(name, 0)
            b.rd(name, expect=expect)
        b.check_sigs([0] * n_tiles)
        compaction_round(b, f"{note}: next compaction", "rr", count_end=True,
                         auto=True, analyse=True)

    def armed_run(auto=True, beats=6, pats=3):
        b.program(seed=rng.getrandbits(p.sig_w) | 1, mask=p.all_tiles,
                  lanes=p.lanes, count=beats * pats * n_tiles,
                  mode=MODE_AUTO if auto else 0, golden=rng.getrandbits(p.sig_w))
        b.wr("IRQ_EN", 7)
        e0 = b.arm()
        start = max(b.clock, e0 + 2 - p.latency)
        end, _ = b.round_robin(start, beats, pats, p.all_tiles, random_data(b))
        return e0, start, end

    for point in range(b.case.get("points", 3)):
        b.note(f"reset while armed, slots arriving ({point})")
        e0, start, end = armed_run()
        b.run_until(rng.randint(start + 2, end - 2), ops=[b.random_window_op])
        b.reset(rng.randint(1, 3))
        b.run_until(end + 4)
        after_reset(f"reset while armed ({point})")

    b.note("reset in the start-pulse clock")
    armed_run()
    b.reset(1)
    b.idle(6 * 4 * n_tiles)
    after_reset("reset in the start-pulse clock")

    b.note("reset in the drain")
    e0, start, end = armed_run(auto=False)
    while b.model.state != DRAIN:
        b.tick()
    b.reset(2)
    after_reset("reset in the drain")

    for sweep, offset in (("sweep 1", 3), ("sweep 2", n_tiles + 3),
                          ("end edge", 2 * n_tiles + 1)):
        b.note(f"reset in the analysis, {sweep}")
        e0, start, end = armed_run()
        while b.model.state != ANALYSE:
            b.tick()
        s_edge = b.model.analyse_start
        b.idle(s_edge + offset - b.clock)
        b.reset(1)
        after_reset(f"reset in {sweep}")

    b.note("reset with a read in flight (its ACK in the reset clock)")
    b.rd("ID")
    b.reset(1)
    b.rd("ID", expect=ID_VALUE)
    b.rd_all("after the reset with a read in flight")


def unit_bus(b):
    """Control slave corners: a request with STB and no CYC (and, in the
    clock of an ACK, CYC with no STB) to every kind of register is ignored,
    in idle clocks, after an accept and in the window's stall clock; whole
    compactions and analyses with such requests in every idle clock; rst_n
    low in the stall clock."""
    p, rng = b.p, b.rng
    b.start()
    b.note("ERROR.ANALYSE_EMPTY set, a mask programmed")
    b.wr("CTRL", CTRL_ANALYSE)
    b.idle(3)
    b.program(seed=rng.getrandbits(p.sig_w), mask=p.all_tiles, lanes=p.lanes,
              count=0)
    b.rd_all("before the requests without CYC")
    ghosts = [(1, REG["CTRL"], CTRL_ARM), (1, REG["CTRL"], CTRL_ANALYSE),
              (1, REG["ERROR"], ERR_ALL), (1, REG["SIG_INDEX"], 5),
              (1, REG["IRQ_EN"], 7), (1, REG["SEED"], rng.getrandbits(32)),
              (1, REG["GOLDEN"], rng.getrandbits(32)), (1, REG["SHIFT_COUNT"], 3),
              (1, REG["MODE"], MODE_AUTO), (1, REG["TILE_MASK0"], 0),
              (1, REG["TILE_MASK1"], 0), (1, REG["LANE_MASK"], 0),
              (1, REG["IRQ_STATUS"], 7), (0, REG["ID"], 0),
              (0, REG["SIG_VALUE"], 0), (0, 0x80, 0), (1, 0xFC, 0)]
    b.note("requests without CYC in idle clocks")
    for we, offset, data in ghosts:
        b.ghost(we, offset, data)
        b.idle(rng.randint(0, 2))
    b.rd_all("after the requests without CYC: nothing changed")
    b.rd("ERROR", expect=ERR_ANALYSE_EMPTY)
    b.rd("STATUS", expect=0)
    b.note("CYC without STB after an accept, and in the stall clock")
    for we, offset, data in ghosts:
        b.rd("STATUS")
        b.ghost(we, offset, data)
        b.wr("SIG_INDEX", rng.randrange(p.n_tiles))
        b.ghost(we, offset, data)
        b.ghost(we, offset, data)
        b.rd("SIG_VALUE")
    b.rd_all("after the requests in ACK and stall clocks: nothing changed")
    b.rd("ERROR", expect=ERR_ANALYSE_EMPTY)
    b.ghost_idle = True
    styles = ("rr", "random", "rr_gap", "rr")
    for index, style in enumerate(styles):
        compaction_round(b, f"requests without CYC in every idle clock ({index})",
                         style, auto=index % 2 == 0, analyse=True)
    b.ghost_idle = False
    b.note("rst_n low in the window's stall clock")
    b.wr("SIG_INDEX", 1)
    b.reset(1)
    for name in REG:
        b.rd(name, expect={"ID": ID_VALUE, "CONFIG": p.config_word,
                           "LANE_MASK": p.lanes}.get(name, 0))
    b.check_sigs([0] * p.n_tiles)
    compaction_round(b, "after the reset in the stall clock", "rr",
                     count_end=True, auto=True, analyse=True)


def rule_round(b, note, plan, active, expect_error, slots, seed):
    """ARM, the strobes of plan [(clock offset, tile, strobe, compacted)]
    from the first sample edge's strobe clock plus one, then ERROR, STOP,
    every signature and the results."""
    p, rng = b.p, b.rng
    b.note(note)
    b.wr("ERROR", ERR_ALL)
    b.program(seed=seed, mask=active, lanes=p.lanes, count=0)
    e0 = b.arm()
    start = max(b.clock, e0 + 2 - p.latency) + 1
    streams = [[] for _ in range(p.n_tiles)]
    for offset, tile, strobe, taken in plan:
        value = rng.getrandbits(p.tam_w)
        b.put(start + offset, tile, strobe, value)
        if taken:
            streams[tile].append(value)
    last = max(offset for offset, _, _, _ in plan)
    b.idle(start + last + p.latency + 6 - b.clock)
    b.rd("ERROR", expect=ERR_STROBE if expect_error else 0)
    b.wr("CTRL", CTRL_STOP)
    b.wait_idle()
    sigs = expected_sigs(b, seed, p.lanes, streams, active)
    b.expect_state(sigs=sigs, slots=slots)
    b.check_sigs(sigs)
    b.results(f"{note}: results")


def unit_edges(b):
    """Edges the other tests leave open: STOP accepted at the ARM's command
    edge (in the start-pulse clock) and one edge later; STOP accepted at a
    count end's stop edge and in the drain; the window at the ARM edge for
    a tile written before and one not; rule breaks of inactive tiles only."""
    p, rng = b.p, b.rng
    lat = p.latency
    n_tiles = p.n_tiles
    b.start()
    b.wr("IRQ_EN", IRQ_DONE)
    for gap in (0, 1, 2):
        seed = rng.getrandbits(p.sig_w)
        b.note(f"STOP accepted {gap + 1} edge(s) after the ARM accept E0")
        b.wr("IRQ_STATUS", IRQ_DONE)
        b.program(seed=seed, mask=p.all_tiles, lanes=p.lanes, count=0)
        e0 = b.clock + 4
        stop_x = e0 + gap + 2
        streams = [[] for _ in range(n_tiles)]
        for offset in range(2, 7):
            tile = (offset - 2) % n_tiles
            value = rng.getrandbits(p.tam_w)
            if e0 + offset < stop_x:
                streams[tile].append(value)
            b.put(e0 + offset - lat, tile, WPC_SHIFT, value)
        b.idle(e0 - b.clock)
        if b.arm() != e0:
            sys.exit("ARM not at the planned edge")
        b.idle(gap)
        if b.wr("CTRL", CTRL_STOP) != e0 + gap + 1:
            sys.exit("STOP not at the planned edge")
        for _ in range(5):
            b.rd("STATUS")
        b.rd("IRQ_STATUS")
        b.wait_idle()
        sigs = expected_sigs(b, seed, p.lanes, streams, p.all_tiles)
        compacted = sum(len(stream) for stream in streams)
        b.expect_state(sigs=sigs, slots=compacted)
        if b.model.compact_end != 1 or b.model.by_count != 0:
            sys.exit("model self-check: STOP after ARM did not end the compaction")
        b.check_sigs(sigs)
        b.results(f"STOP {gap + 1} edge(s) after ARM: results")

    for offset in (0, 1, 2):
        seed = rng.getrandbits(p.sig_w)
        count = 3
        b.note(f"count end at X, STOP accepted at X + {offset}")
        b.program(seed=seed, mask=p.all_tiles, lanes=p.lanes, count=count)
        b.arm()
        first = b.clock + 4
        stop_x = first + count - 1
        streams = [[] for _ in range(n_tiles)]
        for index in range(count + 3):
            tile = index % n_tiles
            value = rng.getrandbits(p.tam_w)
            if index < count:
                streams[tile].append(value)
            b.put(first + index - lat, tile, WPC_SHIFT, value)
        b.idle(stop_x + offset - b.clock)
        if b.wr("CTRL", CTRL_STOP) != stop_x + offset:
            sys.exit("STOP not at the planned edge")
        b.wait_idle()
        sigs = expected_sigs(b, seed, p.lanes, streams, p.all_tiles)
        b.expect_state(sigs=sigs, slots=count)
        if b.model.by_count != 1:
            sys.exit("model self-check: a STOP after the count end changed BY_COUNT")
        b.check_sigs(sigs)
        b.results(f"count end, STOP at X + {offset}: results")

    b.note("window at the ARM edge: a tile not written before, a tile written")
    unwritten = rng.randrange(n_tiles)
    written = (unwritten + 1 + rng.randrange(n_tiles - 1)) % n_tiles
    seed = rng.getrandbits(p.sig_w)
    mask = p.all_tiles & ~(1 << unwritten)
    b.program(seed=seed, mask=mask, lanes=p.lanes, count=0)
    e0 = b.arm()
    start = max(b.clock, e0 + 2 - lat)
    end, streams = b.round_robin(start, 2, 1, p.all_tiles, random_data(b))
    b.run_until(end + lat + 2)
    b.wr("CTRL", CTRL_STOP)
    b.wait_idle()
    before = expected_sigs(b, seed, p.lanes, streams, mask)
    b.expect_state(sigs=before)
    for tile in (unwritten, written):
        new_seed = rng.getrandbits(p.sig_w)
        while new_seed in (seed, before[tile]):
            new_seed = rng.getrandbits(p.sig_w)
        b.note(f"window on tile {tile} across ARM with a new seed")
        b.wr("SEED", new_seed)
        b.wr("SIG_INDEX", tile)
        b.idle(1)
        b.arm()
        for _ in range(4):
            b.rd("SIG_VALUE")
        b.wr("CTRL", CTRL_STOP)
        b.wait_idle()
        b.expect_state(sigs=[new_seed] * n_tiles)
        # Back to the first run's signatures for the next tile.
        b.program(seed=seed, mask=mask, lanes=p.lanes, count=0)
        e0 = b.arm()
        start = max(b.clock, e0 + 2 - lat)
        end, streams = b.round_robin(start, 2, 1, p.all_tiles, random_data(b))
        b.run_until(end + lat + 2)
        b.wr("CTRL", CTRL_STOP)
        b.wait_idle()
        before = expected_sigs(b, seed, p.lanes, streams, mask)
        b.expect_state(sigs=before)

    sh = WPC_SHIFT
    first_inactive, last_inactive = n_tiles - 2, n_tiles - 1
    active = p.all_tiles & ~(0b11 << first_inactive)
    seed = rng.getrandbits(p.sig_w)
    rule_round(b, "two inactive tiles shift in one clock",
               [(0, 0, sh, True), (2, first_inactive, sh, False),
                (2, last_inactive, sh, False), (4, 1, sh, True)],
               active, True, 2, seed)
    rule_round(b, "one inactive tile in consecutive clocks",
               [(0, 0, sh, True), (2, first_inactive, sh, False),
                (3, first_inactive, sh, False), (5, 1, sh, True)],
               active, True, 2, seed)
    rule_round(b, "an inactive tile, then an active tile in the next clock",
               [(0, first_inactive, sh, False), (1, 0, sh, True),
                (2, last_inactive, sh, False), (3, 1, sh, True)],
               active, False, 2, seed)
    rule_round(b, "inactive tiles in turn, one a clock",
               [(0, first_inactive, sh, False), (1, last_inactive, sh, False),
                (2, first_inactive, sh, False), (4, 0, sh, True)],
               active, False, 1, seed)


def unit_xlanes(b):
    """Known-unknown lanes: every WPO bit the chapter says is not sampled
    is unknown (xmask.hex; Icarus drives X there, Verilator the random
    value), so a sample from a masked lane, another tile or another clock
    spoils a signature; random and beat-protocol rounds with partial,
    single and empty lane masks, STOP and count ends, the analyses."""
    p, rng = b.p, b.rng
    b.start()
    styles = ("rr", "random", "rr_gap")
    for index in range(b.case.get("rounds", 9)):
        lanes = (rng.getrandbits(p.tam_w), 1 << rng.randrange(p.tam_w),
                 p.lanes & ~(1 << rng.randrange(p.tam_w)))[index % 3]
        compaction_round(b, f"unknown lanes round {index}", styles[index % 3],
                         lanes=lanes)
    compaction_round(b, "no lane", "rr", lanes=0, analyse=True)
    compaction_round(b, "all lanes, unknown elsewhere", "random", lanes=p.lanes,
                     strobe_all=True)


UNIT_TESTS = {"sig": unit_sig, "rmw": unit_rmw, "vote": unit_vote,
              "sweep": unit_sweep, "count": unit_count, "regs": unit_regs,
              "strobe": unit_strobe, "reset": unit_reset, "bus": unit_bus,
              "edges": unit_edges, "xlanes": unit_xlanes}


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
                        help="prove the chapter's figures")
    parser.add_argument("--case")
    parser.add_argument("--out")
    args = parser.parse_args()
    if args.check:
        failures = check_figures(print)
        print(f"model check: {failures} failures")
        if failures:
            sys.exit(1)
    if args.case:
        if not args.out:
            parser.error("--case needs --out")
        case = read_case(args.case)
        test = str(case.get("test", ""))
        if test in UNIT_TESTS:
            bench = UnitBench(case)
            UNIT_TESTS[test](bench)
            bench.idle(4)
        elif test in CHIP_TESTS:
            bench = ChipBench(case)
            CHIP_TESTS[test](bench)
        else:
            sys.exit(f"unknown test '{test}' in {args.case}")
        bench.write(args.out)
        print(f"{args.case}: written to {args.out}")
    elif not args.check:
        parser.error("give --check or --case")


# ---------------------------------------------------------------------------
# Chip level: engine, PRPG, N_TILES wrappers and behavioural tiles, the MISR
# on the return path (field self-test)
# ---------------------------------------------------------------------------

# Chip testbench commands (tb/misr/herd_tam_misr_chip_tb.sv).
(X_END, X_CONFIG, X_CHAIN, X_SPLIT, X_EWR, X_ERD, X_PWR, X_PRD, X_MWR,
 X_MRD, X_EWAITIDLE, X_EWAITIRQ, X_PWAITIDLE, X_MWAITIRQ, X_FAULTCLR,
 X_FAULT, X_MSIG, X_MAPS, X_TALLY, X_FIGURE, X_PRINT, X_WAIT) = range(22)
# X_TALLY classes and X_FIGURE sources.
T_GOOD, T_OBSERVED, T_UNOBSERVED = 0, 1, 2
SRC_PRPG, SRC_ENGINE = 0, 1
SOURCE_NAMES = {SRC_PRPG: "prpg", SRC_ENGINE: "engine"}


class ChipBench:
    """Script of one chip-level test and the state of every tile."""

    MEM_WORDS = 8192
    MAX_CELLS = 512

    def __init__(self, case):
        self.case = case
        self.use_prpg = case.get("use_prpg", 1)
        self.pre = case.get("tam_pre", 0)
        self.post = case.get("tam_post", 0)
        self.ret = case.get("tam_ret", 0)
        tam_latency = self.pre + self.use_prpg + self.post + self.ret
        self.params = engine.Params(case.get("n_tiles", 16), case.get("tam_w", 8),
                                    case.get("chain_len", 256), tam_latency)
        params = self.params
        self.mp = Params(params.n_tiles, params.tam_w, case.get("sig_w", 32),
                         case.get("misr_latency", 0))
        self.prpg_w = case.get("prpg_w", 32)
        self.prpg = prpgm.Prpg(params.n_tiles, params.tam_w, params.chain_len,
                               self.prpg_w)
        self.rng = random.Random(case.get("seed", 1))
        self.chains = engine.balanced_chains(params, params.chain_len)
        if sum(self.chains) > self.MAX_CELLS:
            sys.exit("core chains exceed the tile model's cells")
        self.shift_beats = ceil_div(params.chain_len, params.tam_w)
        self.all_tiles = (1 << params.n_tiles) - 1
        self.sc = prpgm.Script(X_END)
        self.mem = {}
        self.next_word = 0x40
        self.tiles = None
        self.golden_tile = None
        self.expected_txt = []
        self.totals = {SRC_PRPG: [0, 0, 0, 0], SRC_ENGINE: [0, 0, 0, 0]}
        config = (tam_latency | (self.prpg_w << 8) | (self.mp.latency << 16)
                  | (self.mp.sig_w << 24) | (self.use_prpg << 31))
        self.sc.add(X_CONFIG, params.n_tiles, params.tam_w, params.chain_len,
                    config, note="parameters the script assumes")
        self.sc.add(X_SPLIT, self.pre, self.post, self.ret,
                    note="TAM flops before and after the PRPG stage, on the return")
        for seg, length in enumerate(self.chains):
            self.sc.add(X_CHAIN, seg, length, note=f"core chain {seg}")

    # -- commands ---------------------------------------------------------------
    def ewr(self, name, data, note=""):
        self.sc.add(X_EWR, engine.REG[name], data, note=note or f"engine {name}")

    def erd(self, name, exp, mask=0xFFFFFFFF, note=""):
        self.sc.add(X_ERD, engine.REG[name], exp, mask, note=note or f"engine {name}")

    def pwr(self, name, data, note=""):
        self.sc.add(X_PWR, prpgm.REG[name], data, note=note or f"PRPG {name}")

    def prd(self, name, exp, mask=0xFFFFFFFF, note=""):
        self.sc.add(X_PRD, prpgm.REG[name], exp, mask, note=note or f"PRPG {name}")

    def mwr(self, name, data, note=""):
        self.sc.add(X_MWR, REG[name], data, note=note or f"MISR {name}")

    def mrd(self, name, exp, mask=0xFFFFFFFF, note=""):
        self.sc.add(X_MRD, REG[name], exp, mask, note=note or f"MISR {name}")

    def label(self, text):
        self.sc.add(X_PRINT, len(self.sc.cmds), note=text)
        self.expected_txt.append(text)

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

    # -- faults -------------------------------------------------------------------
    def random_fault(self):
        params, rng = self.params, self.rng
        kind = rng.choice((engine.F_CELL, engine.F_CELL, engine.F_LOGIC,
                           engine.F_LOGIC, engine.F_OUT, engine.F_IN))
        limit = {engine.F_CELL: sum(self.chains), engine.F_LOGIC: sum(self.chains),
                 engine.F_OUT: params.n_out, engine.F_IN: params.n_in}[kind]
        return (kind, rng.randrange(limit), rng.getrandbits(1))

    def set_faults(self, faults):
        """faults: {tile: [(kind, index, value)]}. Every tile model restarts:
        the preload run that follows overwrites every cell."""
        self.sc.add(X_FAULTCLR, note="no fault")
        for tile, rows in sorted(faults.items()):
            for kind, index, value in rows:
                self.sc.add(X_FAULT, tile, kind, index, value,
                            note=f"tile {tile}: {engine.FAULT_NAMES[kind]} "
                            f"{index} stuck at {value}")
        self.faults = faults
        self.tiles = [engine.Tile(self.params, self.chains, faults.get(t, ()))
                      for t in range(self.params.n_tiles)]
        self.golden_tile = engine.Tile(self.params, self.chains)

    # -- the two sources ------------------------------------------------------------
    def shift_all(self, stimulus, pat_count, mask):
        """Every tile of `mask` through pat_count patterns of the given
        stimulus per shift beat; returns the responses [tile][slot] and the
        fault-free tile's."""
        beats = self.shift_beats
        streams = {}
        for tile in range(self.params.n_tiles):
            if (mask >> tile) & 1:
                streams[tile] = []
        golden = []
        for pat in range(pat_count):
            for beat in range(beats):
                stim = stimulus[pat * beats + beat]
                for tile in streams:
                    streams[tile].append(self.tiles[tile].shift(stim))
                golden.append(self.golden_tile.shift(stim))
            for tile in streams:
                self.tiles[tile].capture()
            self.golden_tile.capture()
        return streams, golden

    def prpg_run(self, label, seed, pat_count, mask):
        prpg = self.prpg
        slots, end_state = prpg.slots(seed, pat_count, self.shift_beats, mask)
        stimulus = prpgm.wpi_history(slots)
        streams, golden = self.shift_all(stimulus, pat_count, mask)
        self.sc.add(X_EWAITIDLE, 4000, note="engine idle before the PRPG runs")
        self.pwr("SEED", seed)
        self.pwr("PAT_COUNT", pat_count)
        self.pwr("SHIFT_BEATS", self.shift_beats)
        self.pwr("TILE_MASK0", mask & 0xFFFFFFFF)
        self.pwr("TILE_MASK1", mask >> 32)
        self.pwr("ERROR", prpgm.ERR_ALL)
        self.pwr("IRQ_STATUS", prpgm.IRQ_DONE)
        self.pwr("CTRL", prpgm.CTRL_START, note=f"{label}: PRPG START")
        cycles = prpg.run_time(pat_count, self.shift_beats)
        self.sc.add(X_PWAITIDLE, 4 * cycles + 1000)
        self.prd("STATUS", prpgm.ST_RUN_END, note="PRPG run ended")
        self.prd("RUN_CYCLES", cycles)
        self.prd("LFSR", end_state)
        self.prd("ERROR", 0)
        return streams, golden

    def engine_run(self, label, pat_count, mask, compare):
        """An inward run; stimulus random, expected from the fault-free tile
        (pattern 0 compared when `compare`: the preload left a known state).
        Returns the responses and the engine's expected fail map."""
        params = self.params
        lanes = params.lanes
        beats = self.shift_beats
        stimulus = [self.rng.getrandbits(8) & lanes for _ in range(pat_count * beats)]
        start_golden = copy.deepcopy(self.golden_tile)
        streams, golden = self.shift_all(stimulus, pat_count, mask)
        seg_len = start_golden.seg_len
        words = []
        fail_map = 0
        high = (~lanes) & 0xFF
        for pat in range(pat_count):
            for beat in range(beats):
                index = pat * beats + beat
                cmp_mask = 0
                if compare:
                    for seg in range(params.tam_w):
                        if beat < seg_len[seg]:
                            cmp_mask |= 1 << seg
                exp = golden[index] if cmp_mask else self.rng.getrandbits(8) & lanes
                for tile, stream in streams.items():
                    if (stream[index] ^ exp) & cmp_mask:
                        fail_map |= 1 << tile
                words.append((stimulus[index] | (self.rng.getrandbits(8) & high))
                             | ((exp | (self.rng.getrandbits(8) & high)) << 8)
                             | ((cmp_mask | (self.rng.getrandbits(8) & high)) << 16)
                             | (self.rng.getrandbits(8) << 24))
        base = self.store(words)
        self.sc.add(X_EWAITIDLE, 4000)
        self.ewr("PAT_BASE", base * 4)
        self.ewr("PAT_COUNT", pat_count)
        self.ewr("SHIFT_BEATS", beats)
        self.ewr("RUN_MODE", 0)
        self.ewr("TILE_MASK0", mask & 0xFFFFFFFF)
        self.ewr("TILE_MASK1", mask >> 32)
        self.ewr("FETCH_TIMEOUT", 0)
        self.ewr("ERROR", engine.ERR_ALL)
        self.ewr("IRQ_STATUS", 1)
        self.ewr("IRQ_EN", 1)
        self.ewr("CTRL", engine.CTRL_START, note=f"{label}: engine START")
        expected = params.run_time(pat_count, beats)
        self.sc.add(X_EWAITIRQ, 4 * expected + 4000)
        self.erd("FAIL_MAP0", fail_map & 0xFFFFFFFF, note="engine fail map")
        self.erd("FAIL_MAP1", fail_map >> 32)
        self.erd("DONE_MAP0", mask & 0xFFFFFFFF)
        self.erd("DONE_MAP1", mask >> 32)
        self.erd("ERROR", 0, note="no engine error")
        self.erd("RUN_CYCLES", expected, note="engine run time")
        return streams, golden, fail_map

    # -- one field self-test ----------------------------------------------------------
    def self_test(self, label, source, faults, misr_mask=None, lanes=None,
                  pat_count=None, seed=None):
        """Faults, a one-pattern preload run (so that the chains hold a
        known capture), ARM, the source's run compacted with a count end and
        AUTO_ANALYSE, then every result against the model."""
        params, mp, rng = self.params, self.mp, self.rng
        n_tiles = params.n_tiles
        misr_mask = self.all_tiles if misr_mask is None else misr_mask
        lanes = mp.lanes if lanes is None else lanes
        pat_count = self.case.get("pats", 6) if pat_count is None else pat_count
        seed = rng.getrandbits(mp.sig_w) if seed is None else seed
        self.label(f"{label}: {SOURCE_NAMES[source]} source, "
                   f"{sum(len(v) for v in faults.values())} faults on tiles "
                   f"{sorted(faults)}, MISR mask 0x{misr_mask:X}, lanes 0x{lanes:X}")
        self.set_faults(faults)
        if source == SRC_PRPG:
            self.prpg_run(f"{label} preload", rng.getrandbits(self.prpg_w) | 1, 1,
                          self.all_tiles)
        else:
            self.engine_run(f"{label} preload", 1, self.all_tiles, compare=False)
        count = pat_count * self.shift_beats * popcount(misr_mask)
        # GOLDEN is written before ARM; its value, the fault-free
        # signature, is known once the main run is modelled below.
        self.mwr("ERROR", ERR_ALL)
        self.mwr("IRQ_STATUS", IRQ_DONE | IRQ_ANALYSED)
        self.mwr("IRQ_EN", IRQ_ANALYSED)
        self.mwr("SEED", seed)
        self.mwr("TILE_MASK0", misr_mask & 0xFFFFFFFF)
        self.mwr("TILE_MASK1", misr_mask >> 32)
        self.mwr("LANE_MASK", lanes)
        self.mwr("SHIFT_COUNT", count)
        self.mwr("MODE", MODE_AUTO)
        golden_cmd = len(self.sc.cmds)
        self.mwr("GOLDEN", 0, note="GOLDEN: the model's fault-free signature")
        self.mwr("CTRL", CTRL_ARM, note=f"{label}: MISR ARM")
        self.mrd("STATUS", ST_BUSY | ST_ARMED, note="armed")
        if source == SRC_PRPG:
            streams, golden = self.prpg_run(f"{label} main run",
                                            rng.getrandbits(self.prpg_w) | 1,
                                            pat_count, self.all_tiles)
        else:
            streams, golden, _ = self.engine_run(f"{label} main run", pat_count,
                                                 self.all_tiles, compare=True)
        golden_sig = compact(seed, [d & lanes for d in golden], mp.sig_w)
        op, _, _, a2, a3, note = self.sc.cmds[golden_cmd]
        self.sc.cmds[golden_cmd] = (op, REG["GOLDEN"], golden_sig, a2, a3, note)
        self.sc.add(X_MWAITIRQ, 4 * n_tiles + 4000, note="MISR analysed")
        sigs = []
        for tile in range(n_tiles):
            if (misr_mask >> tile) & 1:
                sigs.append(compact(seed, [d & lanes for d in streams[tile]], mp.sig_w))
            else:
                sigs.append(seed)
        fail = 0
        for tile in range(n_tiles):
            if (misr_mask >> tile) & 1 and sigs[tile] != golden_sig:
                fail |= 1 << tile
        maj, maj_count, active_count, outliers, majority = vote(sigs, misr_mask)
        status = ST_COMPACT_END | ST_BY_COUNT | ST_ANALYSED
        status |= ST_MAJORITY if majority else ST_NO_MAJORITY
        status |= ST_ANY_FAIL if fail else 0
        self.mrd("STATUS", status, note="compacted by count, analysed")
        self.mrd("ERROR", 0, note="no MISR error")
        self.mrd("SLOT_COUNT", count)
        self.mrd("ACTIVE_MAP0", misr_mask & 0xFFFFFFFF)
        self.mrd("ACTIVE_MAP1", misr_mask >> 32)
        self.mrd("FAIL_MAP0", fail & 0xFFFFFFFF, note="golden compare")
        self.mrd("FAIL_MAP1", fail >> 32)
        self.mrd("OUTLIER_MAP0", outliers & 0xFFFFFFFF, note="vote outliers")
        self.mrd("OUTLIER_MAP1", outliers >> 32)
        self.mrd("MAJ_VALUE", maj, note="majority signature")
        self.mrd("VOTE", maj_count | (active_count << 16))
        for tile in range(n_tiles):
            self.sc.add(X_MSIG, tile, sigs[tile], note=f"tile {tile} signature")
        self.sc.add(X_MAPS, note="maps for the tally")
        observed = unobserved = 0
        for tile in range(n_tiles):
            if not (misr_mask >> tile) & 1:
                continue
            if tile not in faults:
                cls = T_GOOD
            elif sigs[tile] != golden_sig:
                cls = T_OBSERVED
                observed += 1
            else:
                cls = T_UNOBSERVED
                unobserved += 1
            self.sc.add(X_TALLY, tile, cls, source)
        self.mwr("IRQ_STATUS", IRQ_DONE | IRQ_ANALYSED)
        self.expected_txt.append(
            f"  golden 0x{golden_sig:X}, fail map 0x{fail:X}, outliers "
            f"0x{outliers:X}, majority {majority}, observed {observed}, "
            f"unobservable {unobserved}")
        if majority and faults and outliers != fail:
            sys.exit("model: outliers and fail map differ with a majority")
        return sigs

    def faulty_tiles(self, count):
        tiles = self.rng.sample(range(self.params.n_tiles), count)
        return {tile: [self.random_fault()] for tile in tiles}

    def figure(self, source):
        self.sc.add(X_FIGURE, source, note=f"{SOURCE_NAMES[source]} figure")

    def write(self, out_dir):
        self.sc.write(out_dir)
        with open(os.path.join(out_dir, "mem.hex"), "w") as mem:
            mem.write("\n".join(f"{self.mem.get(i, 0):08x}"
                                for i in range(self.MEM_WORDS)) + "\n")
        with open(os.path.join(out_dir, "expected.txt"), "w") as txt:
            txt.write("\n".join(self.expected_txt) + "\n")


def chip_selftest(bench):
    """Field self-test at chip level. The PRPG (when built in) and the
    engine each drive a fault-free run and runs with seeded stuck faults on
    a few tiles; the MISR compacts every tile with a count end and analyses
    on its own."""
    params = bench.params
    case = bench.case
    n_tiles = params.n_tiles
    most = max(1, (n_tiles - 1) // 2 - 1)
    bench.broadcast_intest()
    sources = ([SRC_PRPG] if bench.use_prpg else []) + [SRC_ENGINE]
    for source in sources:
        name = SOURCE_NAMES[source]
        rounds = case.get(f"{name}_rounds", 4)
        bench.self_test(f"{name} fault-free", source, {})
        for index in range(rounds):
            count = bench.rng.randint(1, min(most, case.get("faulty_max", 5)))
            bench.self_test(f"{name} faults {index}", source, bench.faulty_tiles(count))
    # A subset of the tiles in the MISR, one lane kept out, the first source.
    mask = bench.rng.getrandbits(n_tiles) | 0b111
    lanes = params.lanes & ~(1 << bench.rng.randrange(params.tam_w)) or params.lanes
    bench.self_test("subset and lane mask", sources[0], bench.faulty_tiles(1),
                    misr_mask=mask, lanes=lanes)
    for source in sources:
        bench.figure(source)


CHIP_TESTS = {"selftest": chip_selftest}

if __name__ == "__main__":
    main()
