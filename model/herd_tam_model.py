"""herd-tam reference model, written from the specification.

Tile next-state and output function of the testbench's behavioural tile,
wrapper boundary register placement and segment stitching, the inward and
outward beat protocols, the serial boundary-register chain, pattern
generation, masking, per-tile diagnosis contexts (fail walk included), stop
on fail (also around a stall of the issue stage), the run-time formula, the
wrapper's two-edge mode change and the parallel bypass register.  Standard
library only.
"""

import random

# Register offsets (specification, section "Registers").
REG = {
    "ID": 0x00, "CONFIG": 0x04, "CTRL": 0x08, "STATUS": 0x0C, "ERROR": 0x10,
    "IRQ_EN": 0x14, "IRQ_STATUS": 0x18, "PAT_BASE": 0x20, "PAT_COUNT": 0x24,
    "SHIFT_BEATS": 0x28, "RUN_MODE": 0x2C, "TILE_MASK0": 0x30,
    "TILE_MASK1": 0x34, "FETCH_TIMEOUT": 0x38, "FAIL_MAP0": 0x40,
    "FAIL_MAP1": 0x44, "ABORT_MAP0": 0x48, "ABORT_MAP1": 0x4C,
    "DONE_MAP0": 0x50, "DONE_MAP1": 0x54, "ACTIVE_MAP0": 0x58,
    "ACTIVE_MAP1": 0x5C, "RUN_CYCLES": 0x60, "STALL_CYCLES": 0x64,
    "FAIL_ADDR": 0x68, "DIAG_INDEX": 0x70, "DIAG_CTX0": 0x74,
    "DIAG_CTX1": 0x78, "SER_CMD": 0x80, "SER_DIN": 0x84, "SER_DOUT": 0x88,
    "WSC_SEL": 0x8C, "FAIL_SKIP": 0x3C, "DIAG_CTX2": 0x7C, "STOP_MAP0": 0x90,
    "STOP_MAP1": 0x94,
}

ID_VALUE = 0x48540100

CTRL_START, CTRL_ABORT, CTRL_SOFT_RESET = 1, 2, 4

ST_RUN_BUSY, ST_SER_BUSY, ST_RUN_END, ST_ABORTED = 1, 2, 4, 8
ST_CAUSE_SHIFT, ST_ANY_FAIL, ST_WSC_EXT, ST_STOPPED = 4, 0x40, 0x80, 0x100
CAUSE_NONE, CAUSE_FETCH, CAUSE_TIMEOUT, CAUSE_SOFTWARE = 0, 1, 2, 3

ERR_FETCH, ERR_TIMEOUT, ERR_START_BUSY = 1, 2, 4
ERR_START_CONFIG, ERR_SER_REFUSED, ERR_WSC_SEL_REFUSED = 8, 16, 32
ERR_ALL = 0x3F

OP_NORMAL, OP_INTEST, OP_EXTEST, OP_ISOLATE, OP_BYPASS = 0x0, 0x1, 0x2, 0x3, 0xF

# Mode codes used by the testbench's port-level mode check.
MODE_NORMAL, MODE_BYPASS, MODE_INTEST, MODE_EXTEST, MODE_ISOLATE = 0, 1, 2, 3, 4

SER_WIR_BCAST, SER_SCAN, SER_RESET = 0, 1, 2
# Clocks of WRSTN low for a wrapper reset or a soft reset (spec: Serial
# commands).
WRSTN_CLOCKS = 2

# Fault kinds of the behavioural tile.
F_NONE, F_CELL, F_LOGIC, F_OUT, F_IN = 0, 1, 2, 3, 4
FAULT_NAMES = {F_CELL: "scan-cell", F_LOGIC: "logic", F_OUT: "func-out",
               F_IN: "func-in"}

FAIL_COUNT_MAX = 0xFFFF


def opcode_mode(opcode):
    """Mode an opcode selects: every undefined opcode acts as BYPASS."""
    return {OP_NORMAL: MODE_NORMAL, OP_INTEST: MODE_INTEST,
            OP_EXTEST: MODE_EXTEST, OP_ISOLATE: MODE_ISOLATE}.get(
                opcode & 0xF, MODE_BYPASS)


def ceil_div(num, den):
    return -(-num // den)


class Params:
    """Top-level parameters of the testbench (engine, wrapper and tile)."""

    def __init__(self, n_tiles=16, tam_w=8, chain_len=256, tam_latency=0,
                 in_w=8, out_w=8, casc_w=4):
        self.n_tiles = n_tiles
        self.tam_w = tam_w
        self.chain_len = chain_len
        self.tam_latency = tam_latency
        self.in_w = in_w
        self.out_w = out_w
        self.casc_w = casc_w
        # The most significant functional bit is the excluded pass-through.
        self.n_in = in_w - 1
        self.n_out = out_w - 1
        if in_w < casc_w + 2 or out_w < casc_w + 1:
            raise ValueError("functional widths too small for the cascade")
        if self.n_in + self.n_out < tam_w:
            raise ValueError("fewer WBR cells than TAM_W")

    @property
    def lanes(self):
        return (1 << self.tam_w) - 1

    def run_time(self, pat_count, shift_beats, outward=False):
        """Clocks from the START accept edge to the end edge (spec: Timing)."""
        beats = shift_beats + (2 if outward else 1)
        return (self.n_tiles * pat_count * beats
                + self.n_tiles + self.tam_latency + 3)


def wbr_cells_per_segment(params):
    """Input and output cells of each segment (spec: WBR cell placement)."""
    seg_in = [[] for _ in range(params.tam_w)]
    seg_out = [[] for _ in range(params.tam_w)]
    for j in range(params.n_in):
        seg_in[j % params.tam_w].append(j)
    for k in range(params.n_out):
        seg_out[(params.n_in + k) % params.tam_w].append(k)
    return seg_in, seg_out


def balanced_chains(params, cells):
    """Core chain lengths so that the segments hold `cells` scan cells in
    total, with segment lengths differing by at most one."""
    seg_in, seg_out = wbr_cells_per_segment(params)
    tam_w = params.tam_w
    base, extra = divmod(cells, tam_w)
    chains = []
    for seg in range(tam_w):
        seg_len = base + (1 if seg < extra else 0)
        core = seg_len - len(seg_in[seg]) - len(seg_out[seg])
        if core < 1:
            raise ValueError("exposed cell count too small for the WBR")
        chains.append(core)
    return chains


class Tile:
    """Behavioural tile inside its wrapper in INTEST.

    State: the core scan cells x[g], g = offset[s] + q for core chain s,
    position q (0 = head).  Effective cell value: the stored value unless the
    cell is stuck.  Functional clock (capture), with xs the effective values,
    u the core inputs (non-excluded input bits) and M cells, NU inputs:
      d[g] = xs[(g - 1) % M] ^ (xs[g] & ~xs[(g + 2) % M]) ^ u[g % NU]
      y[k] = xs[(7k) % M] ^ (xs[(7k + 3) % M] & xs[(7k + 4) % M])
    """

    def __init__(self, params, chains, faults=()):
        self.params = params
        self.chains = list(chains)
        self.offset = []
        acc = 0
        for length in self.chains:
            self.offset.append(acc)
            acc += length
        self.m_cells = acc
        self.x = [0] * acc
        self.win = [0] * params.n_in
        self.wout = [0] * params.n_out
        self.faults = list(faults)
        self.stuck = {(kind, index): value for kind, index, value in faults}
        seg_in, seg_out = wbr_cells_per_segment(params)
        # Segment s head to tail: input cells, core chain s, output cells.
        self.segs = []
        for seg in range(params.tam_w):
            cells = [("i", j) for j in seg_in[seg]]
            cells += [("c", self.offset[seg] + q)
                      for q in range(self.chains[seg])]
            cells += [("o", k) for k in seg_out[seg]]
            self.segs.append(cells)
        self.seg_len = [len(cells) for cells in self.segs]
        # Stuck core cells by segment position, the last fault named winning.
        self.seg_stuck = [
            [(position, self.stuck[(F_CELL, index)])
             for position, (kind, index) in enumerate(cells)
             if kind == "c" and (F_CELL, index) in self.stuck]
            for cells in self.segs]
        self._pack()

    def _stuck(self, kind, index, value):
        # The last fault named on a bit wins.
        return self.stuck.get((kind, index), value)

    def _stores(self):
        return {"i": self.win, "o": self.wout, "c": self.x}

    def _pack(self):
        """Stored cell values into the per-segment shift state."""
        stores = self._stores()
        self.state = [[stores[kind][index] for kind, index in cells]
                      for cells in self.segs]

    def _unpack(self):
        stores = self._stores()
        for cells, values in zip(self.segs, self.state):
            for (kind, index), value in zip(cells, values):
                stores[kind][index] = value

    def shift(self, stimulus):
        """One shift beat: returns the tails sampled before the shift.  Each
        cell takes its predecessor's flop output, which is the stored value
        unless the predecessor is a stuck core cell."""
        response = 0
        for seg, values in enumerate(self.state):
            over = self.seg_stuck[seg]
            if over:
                values = list(values)
                for position, value in over:
                    values[position] = value
            response |= values[-1] << seg
            self.state[seg] = [(stimulus >> seg) & 1] + values[:-1]
        return response

    def outputs(self, xs):
        m_cells = self.m_cells
        y = []
        for k in range(self.params.n_out):
            val = (xs[(7 * k) % m_cells]
                   ^ (xs[(7 * k + 3) % m_cells] & xs[(7 * k + 4) % m_cells]))
            y.append(self._stuck(F_OUT, k, val))
        return y

    def capture(self):
        """INTEST capture clock: core state takes d, output cells take y,
        input cells hold."""
        self._unpack()
        m_cells = self.m_cells
        n_in = self.params.n_in
        u = [self._stuck(F_IN, i, self.win[i]) for i in range(n_in)]
        xs = [self._stuck(F_CELL, g, self.x[g]) for g in range(m_cells)]
        d = []
        for g in range(m_cells):
            val = (xs[(g - 1) % m_cells]
                   ^ (xs[g] & (1 - xs[(g + 2) % m_cells]))
                   ^ u[g % n_in])
            d.append(self._stuck(F_LOGIC, g, val))
        y = self.outputs(xs)
        self.x = d
        self.wout = y
        self._pack()


class PatternSet:
    """Records of one inward run: stimulus, expected, mask per shift beat."""

    def __init__(self, params, chains, shift_beats, pat_count, rng,
                 directed=False, mask_drop=0.0, junk=True, mask_ones=False):
        self.params = params
        self.chains = chains
        self.shift_beats = shift_beats
        self.pat_count = pat_count
        lanes = params.lanes
        golden = Tile(params, chains)
        self.seg_len = golden.seg_len
        if max(self.seg_len) > shift_beats:
            raise ValueError("segment longer than SHIFT_BEATS")
        directed_stim = [0x00, lanes, 0x55 & lanes, 0xAA & lanes]
        self.stim = []
        self.resp = []
        self.expected = []
        self.mask = []
        self.records = []
        for pat in range(pat_count):
            stim_row, resp_row, exp_row, mask_row, rec_row = [], [], [], [], []
            for beat in range(shift_beats):
                if directed and 1 <= pat <= len(directed_stim):
                    stim = directed_stim[pat - 1]
                    if pat >= 3:
                        stim = stim ^ (lanes if beat % 2 else 0)
                else:
                    stim = rng.getrandbits(8) & lanes
                resp = golden.shift(stim)
                if pat == 0:
                    mask = 0
                else:
                    mask = 0
                    for seg in range(params.tam_w):
                        if beat < self.seg_len[seg]:
                            mask |= 1 << seg
                    if mask_drop > 0.0:
                        for seg in range(params.tam_w):
                            if rng.random() < mask_drop:
                                mask &= ~(1 << seg)
                exp = resp if pat > 0 else rng.getrandbits(8) & lanes
                # mask_ones: compare only the lanes that expect 1, so a WPO
                # forced to 0 fails every compared lane.
                if mask_ones:
                    mask &= exp
                stim_row.append(stim)
                resp_row.append(resp)
                exp_row.append(exp)
                mask_row.append(mask)
                # Lane bits at or above TAM_W and the reserved byte are
                # ignored by the engine: fill them with junk.
                high = (~lanes) & 0xFF
                rec_stim = stim | (rng.getrandbits(8) & high if junk else 0)
                rec_exp = exp | (rng.getrandbits(8) & high if junk else 0)
                rec_mask = mask | (rng.getrandbits(8) & high if junk else 0)
                reserved = rng.getrandbits(8) if junk else 0
                rec_row.append(rec_stim | (rec_exp << 8) | (rec_mask << 16)
                               | (reserved << 24))
            golden.capture()
            self.stim.append(stim_row)
            self.resp.append(resp_row)
            self.expected.append(exp_row)
            self.mask.append(mask_row)
            self.records.append(rec_row)

    def restrict(self, keep):
        """Compare nothing in the records where keep(pattern, beat) is
        false (their mask lanes cleared; junk above TAM_W stays)."""
        lanes = self.params.lanes
        for pat in range(self.pat_count):
            for beat in range(self.shift_beats):
                if not keep(pat, beat):
                    self.mask[pat][beat] = 0
                    self.records[pat][beat] &= ~(lanes << 16)

    def compared(self, pat, beat):
        """Lanes compared in shift beat `beat` of pattern `pat` that expect 1."""
        return (self.expected[pat][beat] & self.mask[pat][beat]
                & self.params.lanes)

    def words(self):
        return [word for row in self.records for word in row]

    def compares(self, faults):
        """Every shift-beat compare [(pattern, beat, fail bits)] of a tile
        with the given faults, in issue order."""
        tile = Tile(self.params, self.chains, faults)
        rows = []
        for pat in range(self.pat_count):
            for beat in range(self.shift_beats):
                resp = tile.shift(self.stim[pat][beat])
                fail = ((resp ^ self.expected[pat][beat])
                        & self.mask[pat][beat] & self.params.lanes)
                rows.append((pat, beat, fail))
            tile.capture()
        return rows

    def context(self, faults, skip=0):
        """Expected per-tile context of a tile with the given faults."""
        return context_of(self.compares(faults), skip)


class Context:
    """Per-tile diagnosis context (spec: The checker).  The first-fail fields
    record the (skip + 1)-th failing compare (FAIL_SKIP = skip), and
    first_valid says whether there was one (spec: Fail walk)."""

    def __init__(self, skip=0):
        self.skip = skip
        self.first_valid = 0
        self.fail = 0
        self.first_pattern = 0
        self.first_beat = 0
        self.first_mask = 0
        self.fail_union = 0
        self.fail_count = 0
        # Failing compares without saturation (for the test's log).
        self.fail_total = 0

    def merge(self, pat, beat, fail):
        if fail == 0:
            return
        self.fail_total += 1
        if not self.first_valid and self.fail_count == self.skip:
            self.first_valid = 1
            self.first_pattern = pat
            self.first_beat = beat
            self.first_mask = fail
        self.fail = 1
        self.fail_count = min(self.fail_count + 1, FAIL_COUNT_MAX)
        self.fail_union |= fail

    def ctx0(self):
        return ((self.first_pattern & 0xFFFF) | ((self.first_beat & 0xFFF) << 16)
                | (self.fail << 31))

    def ctx1(self):
        return (self.first_mask | (self.fail_union << 8)
                | (self.fail_count << 16))

    def ctx2(self):
        return self.first_valid


def context_of(compares, skip=0, issued=None, slot=None):
    """Context from a tile's compares [(pattern, beat, fail bits)] in issue
    order; with `issued`, only the compares whose slot index slot(pattern,
    beat) is below it (a run stopped on a fail)."""
    ctx = Context(skip)
    for pat, beat, fail in compares:
        if issued is not None and slot(pat, beat) >= issued:
            break
        ctx.merge(pat, beat, fail)
    return ctx


def first_fail_slot(params, beats, compares, mask):
    """Slot index k = N_TILES * (Lp * p + b) + t of the run's first failing
    compare of an active tile, or None.  `beats` is Lp (L + 1 inward, L + 2
    outward), `compares` {tile: [(pattern, beat, fail)]}."""
    n_tiles = params.n_tiles
    first = None
    for tile, rows in compares.items():
        if not (mask >> tile) & 1:
            continue
        for pat, beat, fail in rows:
            if fail:
                k = n_tiles * (beats * pat + beat) + tile
                first = k if first is None else min(first, k)
                break
    return first


def stop_point(params, pat_count, beats, compares, mask):
    """Stop on fail (spec: Timing, Stop on fail).  Returns (k, issued): the
    slot index k of the run's first failing compare of an active tile and
    the number of slots issued, k + 2 + TAM_LATENCY, when the run stops;
    (None, every slot) when it has no failing compare or the first one comes
    too late for a stop."""
    total = params.n_tiles * pat_count * beats
    first = first_fail_slot(params, beats, compares, mask)
    if first is None or first + 2 + params.tam_latency > total - 1:
        return None, total
    return first, first + 2 + params.tam_latency


def first_slot_of_record(params, record, shift_beats, outward=False):
    """Slot index of the first slot of the shift beat that fetches record
    `record` = p * L + b (spec: Beats, patterns and records)."""
    beats = shift_beats + (2 if outward else 1)
    pat, beat = divmod(record, shift_beats)
    return params.n_tiles * (beats * pat + beat)


def issue_edges(params, total, hold_slot=None, hold_clocks=None):
    """Issue edge, counted from the START accept edge E0, of each of the
    `total` slots of a run whose one stall holds the first slot of a shift
    beat, slot `hold_slot`, for `hold_clocks` clocks (spec: Timing, Stall):
    the slots before it issue at I0 + j, I0 = N_TILES + 1, the later ones
    that many clocks later.  With hold_clocks None the record never comes:
    slot hold_slot and every later one never issue (None)."""
    edges = []
    for slot in range(total):
        if hold_slot is None or slot < hold_slot:
            edges.append(slot_edge(params, slot))
        elif hold_clocks is None:
            edges.append(None)
        else:
            edges.append(slot_edge(params, slot) + hold_clocks)
    return edges


def stop_edge(params, edges, first):
    """Stop on fail with stalls (spec: Timing, Stop on fail): the stop edge
    S = If + 2 + TAM_LATENCY, If the issue edge of the first failing slot
    `first`; None without a failing slot or when S comes after the edge at
    which the run's last slot would issue (a last slot that never issues
    comes after every edge)."""
    if first is None or edges[first] is None:
        return None
    stop = edges[first] + 2 + params.tam_latency
    if edges[-1] is not None and stop > edges[-1]:
        return None
    return stop


def cut_slots(params, edges, cut):
    """Slots issued before a stop or an abort taken at edge `cut` (no slot
    issues at the cut or later), and the lost slots counted in STALL_CYCLES:
    the issue edges from I0 to cut - 1 at which no slot issued (the clock
    ending at the cut is not a lost slot)."""
    issued = sum(1 for edge in edges if edge is not None and edge < cut)
    return issued, cut - slot_edge(params, 0) - issued


def prefill_stalls(params, latency):
    """Stall clocks of a run whose pattern slave answers every request after
    `latency` clocks with no STALL (spec: Timing): record 0's request is
    accepted at E0 + 2 and its record is usable at E0 + 3 + latency, while
    the first slot is due at I0 = E0 + N_TILES + 1; the prefetch covers every
    later record."""
    return max(0, latency + 2 - params.n_tiles)


def slot_edge(params, slot):
    """Edge, counted from the START accept edge E0, at which slot index
    `slot` issues in a run without stalls (spec: Timing, I0 = E0 + N + 1)."""
    return params.n_tiles + 1 + slot


def strobe_counts(params, beats, shift_beats, issued, tile):
    """Shift, capture and update strobes of a tile over the first `issued`
    slots of a run (an outward pattern has its update beat before the
    capture beat)."""
    n_tiles = params.n_tiles
    counts = [0, 0, 0]
    if tile >= issued:
        return counts
    slots = (issued - 1 - tile) // n_tiles + 1
    for index in range(slots):
        beat = index % beats
        if beat < shift_beats:
            counts[0] += 1
        elif beat == beats - 1:
            counts[1] += 1
        else:
            counts[2] += 1
    return counts


def random_fault(params, m_cells, rng):
    """One seeded stuck-at fault: (kind, index, value)."""
    pick = rng.random()
    if pick < 0.40:
        kind, limit = F_CELL, m_cells
    elif pick < 0.70:
        kind, limit = F_LOGIC, m_cells
    elif pick < 0.85:
        kind, limit = F_OUT, params.n_out
    else:
        kind, limit = F_IN, params.n_in
    return (kind, rng.randrange(limit), rng.getrandbits(1))


def wir_bits(params, opcodes):
    """Bit stream of a chain-long WIR scan: bit j goes to (and comes from)
    tile N-1-floor(j/4), opcode bit j mod 4 (spec: Serial commands)."""
    bits = []
    for j in range(4 * params.n_tiles):
        tile = params.n_tiles - 1 - j // 4
        bits.append((opcodes[tile] >> (j % 4)) & 1)
    return bits


def chunks(bits, size=32):
    out = []
    for start in range(0, len(bits), size):
        part = bits[start:start + size]
        word = 0
        for i, bit in enumerate(part):
            word |= bit << i
        out.append((word, len(part)))
    return out


# ---------------------------------------------------------------------------
# Outward (EXTEST) interconnect test of the cascade ring
# ---------------------------------------------------------------------------

# Cascade wire faults of the testbench's ring, coded as its cascade command
# takes them: wire i of pair k (tile k -> tile k+1) stuck at 0 or 1, or
# swapped with wire i+1.
W_NONE, W_SA0, W_SA1, W_SWAP = 0, 1, 2, 3
WIRE_FAULT_NAMES = {W_SA0: "stuck-at-0", W_SA1: "stuck-at-1", W_SWAP: "swapped"}

# Safe value of the tile outputs in the testbench (low OUT_W bits).
OUT_SAFE_WORD = 0x3C3CC3C3
IN_SAFE_WORD = 0x5A5AA5A5


def wbr_length(params):
    """Serial WBR length n_in + n_out and the outward SHIFT_BEATS, the
    longest segment: ceil((n_in + n_out) / TAM_W) (spec: WBR)."""
    cells = params.n_in + params.n_out
    return cells, ceil_div(cells, params.tam_w)


class WbrTile:
    """A wrapper in EXTEST: its WBR segments without the core chains.

    Segment s head to tail: input cells j with j mod TAM_W = s, then output
    cells k with (n_in + k) mod TAM_W = s.  Input cell j sits on the j-th
    non-excluded input bit (the excluded bit is the top one and has no cell),
    output cell k on output bit k.  A shift samples every tail and moves the
    beat's stimulus in at the heads; update loads the output update stages
    from their shift stages; capture loads the input cells' shift stages from
    the tile inputs and holds the output cells (spec: Cell actions)."""

    def __init__(self, params):
        self.params = params
        seg_in, seg_out = wbr_cells_per_segment(params)
        self.segs = [[("i", j) for j in seg_in[seg]]
                     + [("o", k) for k in seg_out[seg]]
                     for seg in range(params.tam_w)]
        self.seg_len = [len(cells) for cells in self.segs]
        self.win = [0] * params.n_in
        self.wout = [0] * params.n_out
        # Update stages leave reset at the ports' safe values.
        self.upd = [(OUT_SAFE_WORD >> k) & 1 for k in range(params.n_out)]

    def _read(self, cell):
        kind, index = cell
        return self.win[index] if kind == "i" else self.wout[index]

    def _write(self, cell, value):
        kind, index = cell
        if kind == "i":
            self.win[index] = value
        else:
            self.wout[index] = value

    def shift(self, stimulus):
        response = 0
        for seg, cells in enumerate(self.segs):
            values = [self._read(cell) for cell in cells]
            response |= values[-1] << seg
            new = [(stimulus >> seg) & 1] + values[:-1]
            for cell, value in zip(cells, new):
                self._write(cell, value)
        return response

    def update(self):
        self.upd = list(self.wout)

    def capture(self, tile_inputs):
        self.win = list(tile_inputs[:self.params.n_in])

    def cell_at(self, seg, beat):
        """Cell whose captured content leaves on lane `seg` in shift beat
        `beat` (position len_s - 1 - beat), or None when masked."""
        if beat >= self.seg_len[seg]:
            return None
        return self.segs[seg][self.seg_len[seg] - 1 - beat]


def cascade_wires(params, out_bits, pair_faults):
    """Values on the cascade wires of one tile pair: the driving tile's
    cascade outputs (output bits CASC_W-1..0) through the pair's faults
    (a dict wire -> kind); swaps first, then stuck wires, as the ring does."""
    casc_w = params.casc_w
    wires = list(out_bits[:casc_w])
    for wire in range(casc_w - 1):
        if pair_faults.get(wire) == W_SWAP:
            wires[wire] = out_bits[wire + 1]
            wires[wire + 1] = out_bits[wire]
    for wire, kind in pair_faults.items():
        if kind == W_SA0:
            wires[wire] = 0
        elif kind == W_SA1:
            wires[wire] = 1
    return wires


def outward_ring(params, stim, shift_beats, pi_values, wire_faults,
                 active=None, upd0=None):
    """Every tile of the ring through an outward run.

    Per pattern: L shift beats (every active tile samples its tails, then
    shifts the broadcast stimulus in), one update beat, one capture beat;
    tile t's inputs at the capture are the cascade wires from tile t-1 (tile
    N-1 for tile 0) after every tile's update, and the primary inputs the
    testbench drives on bits CASC_W..n_in-1.  A tile outside the `active`
    mask gets no strobe: it never shifts, updates or captures, and keeps
    driving the update-stage values `upd0` gives it (the ports' safe values
    when None).  Returns the responses [tile][pattern][beat], the
    update-stage values [pattern] of the first active tile, and every tile's
    update stages at the end."""
    n_tiles = params.n_tiles
    if active is None:
        active = (1 << n_tiles) - 1
    live = [tile for tile in range(n_tiles) if (active >> tile) & 1]
    tiles = [WbrTile(params) for _ in range(n_tiles)]
    if upd0 is not None:
        for tile in range(n_tiles):
            tiles[tile].upd = list(upd0[tile])
    resp = [[] for _ in range(n_tiles)]
    drives = []
    for row in stim:
        rows = [[] for _ in range(n_tiles)]
        for beat in range(shift_beats):
            for tile in live:
                rows[tile].append(tiles[tile].shift(row[beat]))
        for tile in live:
            tiles[tile].update()
        drives.append(list(tiles[live[0]].upd))
        for tile in live:
            prev = (tile - 1) % n_tiles
            wires = cascade_wires(params, tiles[prev].upd,
                                  wire_faults.get(prev, {}))
            pis = [(pi_values[tile] >> i) & 1
                   for i in range(params.n_in - params.casc_w)]
            tiles[tile].capture(wires + pis)
        for tile in range(n_tiles):
            resp[tile].append(rows[tile])
    return resp, drives, [list(tile.upd) for tile in tiles]


def safe_update_stages(params):
    """Update stages of every tile out of reset (rst_n or WRSTN)."""
    return [[(OUT_SAFE_WORD >> k) & 1 for k in range(params.n_out)]
            for _ in range(params.n_tiles)]


class OutwardPatternSet:
    """Records of one outward run, every tile driven with the same primary
    inputs `pi_value`; expected values from the fault-free ring."""

    def __init__(self, params, shift_beats, pat_count, rng, pi_value,
                 junk=True):
        self.params = params
        self.shift_beats = shift_beats
        self.pat_count = pat_count
        self.pi_value = pi_value
        lanes = params.lanes
        self.geometry = WbrTile(params)
        self.seg_len = self.geometry.seg_len
        if max(self.seg_len) > shift_beats:
            raise ValueError("segment longer than SHIFT_BEATS")
        self.stim = [[rng.getrandbits(8) & lanes for _ in range(shift_beats)]
                     for _ in range(pat_count)]
        resp, self.drives, _ = outward_ring(params, self.stim, shift_beats,
                                            [pi_value] * params.n_tiles, {})
        for tile in range(1, params.n_tiles):
            if resp[tile] != resp[0]:
                raise ValueError("fault-free tiles disagree")
        self.expected, self.mask, self.records = [], [], []
        high = (~lanes) & 0xFF
        for pat in range(pat_count):
            exp_row, mask_row, rec_row = [], [], []
            for beat in range(shift_beats):
                mask = 0
                if pat > 0:
                    for seg in range(params.tam_w):
                        if beat < self.seg_len[seg]:
                            mask |= 1 << seg
                exp = resp[0][pat][beat] if pat > 0 else rng.getrandbits(8) & lanes
                exp_row.append(exp)
                mask_row.append(mask)
                rec_stim = self.stim[pat][beat] | (rng.getrandbits(8) & high if junk else 0)
                rec_exp = exp | (rng.getrandbits(8) & high if junk else 0)
                rec_mask = mask | (rng.getrandbits(8) & high if junk else 0)
                reserved = rng.getrandbits(8) if junk else 0
                rec_row.append(rec_stim | (rec_exp << 8) | (rec_mask << 16)
                               | (reserved << 24))
            self.expected.append(exp_row)
            self.mask.append(mask_row)
            self.records.append(rec_row)

    def words(self):
        return [word for row in self.records for word in row]

    def covers_every_wire_fault(self):
        """Every cascade wire drives both values, and every neighbour pair
        differs, in some capture that a later pattern unloads (patterns
        0..P-2): then every single stuck or swapped wire is detected."""
        tested = self.drives[:self.pat_count - 1]
        casc_w = self.params.casc_w
        for wire in range(casc_w):
            if len({row[wire] for row in tested}) < 2:
                return False
        for wire in range(casc_w - 1):
            if all(row[wire] == row[wire + 1] for row in tested):
                return False
        return True

    def compares(self, wire_faults, mask, upd0=None):
        """Every shift-beat compare [(pattern, beat, fail bits)] of every
        active tile, in issue order, with the given wire faults ({pair:
        {wire: kind}}), all tiles at the same primary inputs, the tiles
        outside `mask` holding the update stages `upd0`.  Returns the
        compares and every tile's update stages after the whole run.  A
        compare depends only on captures before it, so a stopped run's
        compares are a prefix of these."""
        params = self.params
        resp, _, upd = outward_ring(params, self.stim, self.shift_beats,
                                    [self.pi_value] * params.n_tiles,
                                    wire_faults, active=mask, upd0=upd0)
        compares = {}
        for tile in range(params.n_tiles):
            if not (mask >> tile) & 1:
                continue
            compares[tile] = [
                (pat, beat, (resp[tile][pat][beat] ^ self.expected[pat][beat])
                 & self.mask[pat][beat] & params.lanes)
                for pat in range(self.pat_count)
                for beat in range(self.shift_beats)]
        return compares, upd

    def contexts(self, wire_faults, mask, upd0=None):
        """Expected context of every active tile (see compares) and every
        tile's update stages after the run."""
        compares, upd = self.compares(wire_faults, mask, upd0)
        return {tile: context_of(rows) for tile, rows in compares.items()}, upd

    def wire_at(self, seg, beat):
        """Cascade wire whose capture leaves on lane `seg` in shift beat
        `beat`, or None (another cell, or masked)."""
        cell = self.geometry.cell_at(seg, beat)
        if cell is None or cell[0] != "i" or cell[1] >= self.params.casc_w:
            return None
        return cell[1]


# ---------------------------------------------------------------------------
# Serial EXTEST: the wrappers' boundary registers on the daisy chain
# ---------------------------------------------------------------------------

class SerialWbrChain:
    """Every wrapper in EXTEST with its WBR as the serial data register.

    A wrapper's serial WBR is its segments concatenated, segment 0 head
    (WSI side) to segment TAM_W-1 tail (WSO side), without the core chains;
    wrapper 0 is nearest the engine's WSI, wrapper N-1's WSO returns to the
    engine (spec: WBR cell placement, The TAM).  Chain position 0 is wrapper
    0's first cell; a chain-long scan's shift j puts its bit at position
    T-1-j and receives the captured content of position T-1-j.  Shift-stage
    values not yet known (X out of reset) are None."""

    def __init__(self, params, upd=None):
        self.params = params
        self.tiles = [WbrTile(params) for _ in range(params.n_tiles)]
        for tile in self.tiles:
            tile.win = [None] * params.n_in
            tile.wout = [None] * params.n_out
        if upd is not None:
            for tile, values in zip(self.tiles, upd):
                tile.upd = list(values)
        self.cells = []
        for index, tile in enumerate(self.tiles):
            for seg in tile.segs:
                for cell in seg:
                    self.cells.append((index, cell))
        self.length = len(self.cells)

    def _get(self, position):
        index, (kind, cell) = self.cells[position]
        tile = self.tiles[index]
        return tile.win[cell] if kind == "i" else tile.wout[cell]

    def _set(self, position, value):
        index, (kind, cell) = self.cells[position]
        tile = self.tiles[index]
        if kind == "i":
            tile.win[cell] = value
        else:
            tile.wout[cell] = value

    def capture(self, pi_values, wire_faults):
        """CaptureWR: input cells take the tile inputs (cascade wires from
        the previous tile's update stages through the wire faults, then the
        primary inputs); output cells hold."""
        params = self.params
        n_tiles = params.n_tiles
        for index, tile in enumerate(self.tiles):
            prev = (index - 1) % n_tiles
            wires = cascade_wires(params, self.tiles[prev].upd,
                                  wire_faults.get(prev, {}))
            pis = [(pi_values[index] >> i) & 1
                   for i in range(params.n_in - params.casc_w)]
            tile.capture(wires + pis)

    def shift(self, bits):
        """ShiftWR clocks, one a bit of `bits`: returns the bits received on
        WSO, sampled before each shift (None where unknown)."""
        received = []
        last = self.length - 1
        for bit in bits:
            received.append(self._get(last))
            for position in range(last, 0, -1):
                self._set(position, self._get(position - 1))
            self._set(0, bit)
        return received

    def update(self):
        """UpdateWR: every output update stage takes its shift stage."""
        for tile in self.tiles:
            if any(value is None for value in tile.wout):
                raise ValueError("update of an unknown shift stage")
            tile.update()

    def load_bits(self, loads, in_loads=None):
        """The bits of a chain-long scan, in shift order, that leave output
        cell k of tile t at loads[t] bit k and input cell j at in_loads[t]
        bit j (0 without in_loads)."""
        bits = [0] * self.length
        for position, (index, (kind, cell)) in enumerate(self.cells):
            if kind == "o":
                bits[self.length - 1 - position] = (loads[index] >> cell) & 1
            elif in_loads is not None:
                bits[self.length - 1 - position] = (in_loads[index] >> cell) & 1
        return bits

    def cascade_cell_at(self, shift):
        """(tile, wire) whose captured content a chain-long scan receives at
        `shift` when it is a cascade input cell, else None."""
        index, (kind, cell) = self.cells[self.length - 1 - shift]
        if kind == "i" and cell < self.params.casc_w:
            return index, cell
        return None


# ---------------------------------------------------------------------------
# Glitch-free mode change (spec: WIR and the glitch-free mode change)
# ---------------------------------------------------------------------------

# Functional select pairs of each instruction: tile-output mux (out_safe,
# out_update) and core-input mux (in_safe, in_cell).  Undefined opcodes act
# as BYPASS, whose functional selects are NORMAL's.
MODE_PAIRS = {
    MODE_NORMAL: ((0, 0), (0, 0)),
    MODE_BYPASS: ((0, 0), (0, 0)),
    MODE_INTEST: ((1, 0), (0, 1)),
    MODE_EXTEST: ((0, 1), (1, 0)),
    MODE_ISOLATE: ((1, 0), (1, 0)),
}

SRC_SAFE, SRC_OTHER, SRC_PLAIN = "safe", "other", "plain"


def select_step(pair, target):
    """One edge of a select pair (safe select, other select) toward the
    target pair: at most one select changes, the safe select is set first
    and cleared last."""
    if sum(a != b for a, b in zip(pair, target)) <= 1:
        return target
    if not pair[0]:
        return (1, pair[1])
    return (1, target[1])


def pair_source(pair):
    """What a mux passes: its safe value, its other source (update stage,
    input cell) or its plain source (core output, tile input)."""
    if pair[0]:
        return SRC_SAFE
    return SRC_OTHER if pair[1] else SRC_PLAIN


def mode_change(old_mode, new_mode):
    """The select pairs in each clock after the UpdateWR edge E1 until the
    change is complete: [(out pair, in pair), ...], the last one the new
    instruction's."""
    pairs = MODE_PAIRS[old_mode]
    target = MODE_PAIRS[new_mode]
    clocks = []
    while True:
        pairs = tuple(select_step(pair, goal) for pair, goal in zip(pairs, target))
        clocks.append(pairs)
        if pairs == target:
            return clocks


def euler_circuit(nodes, start):
    """A closed walk over every ordered pair (a, b) of `nodes`, a = b
    included, starting and ending at `start` (Hierholzer)."""
    unused = {node: [other for other in nodes] for node in nodes}
    stack, walk = [start], []
    while stack:
        node = stack[-1]
        if unused[node]:
            stack.append(unused[node].pop(0))
        else:
            walk.append(stack.pop())
    return walk[::-1]


def select_walk(old_mode, targets):
    """The select pairs after each edge from E1 on, the target at edge i
    being targets[i] (the last one from there on; WRSTN in an intermediate
    clock makes NORMAL the target at the next edge), until the pairs are the
    last target's."""
    pairs = MODE_PAIRS[old_mode]
    clocks = []
    edge = 0
    while True:
        target = MODE_PAIRS[targets[min(edge, len(targets) - 1)]]
        pairs = tuple(select_step(pair, goal) for pair, goal in zip(pairs, target))
        clocks.append(pairs)
        edge += 1
        if edge >= len(targets) and pairs == MODE_PAIRS[targets[-1]]:
            return clocks


# ---------------------------------------------------------------------------
# Parallel bypass register (spec: Wrapper boundary register, Strobes in one
# clock; The TAM; Beats, patterns and records)
# ---------------------------------------------------------------------------

def bypass_compares(params, stim, expected, mask, modes, active, before):
    """An inward run over wrappers in BYPASS, NORMAL or ISOLATE.  stim,
    expected and mask are [pattern][shift beat]; modes and before hold each
    tile's mode and bypass register at START.  In BYPASS the WPO sampled in
    a shift slot is the bypass register before that slot's shift, which
    then takes the beat's stimulus; in NORMAL and ISOLATE WPO is 0 and the
    strobes are ignored; a capture beat moves nothing.  Returns the compares
    {tile: [(pattern, beat, fail)]} of the active tiles and every tile's
    bypass register after the run."""
    lanes = params.lanes
    after = list(before)
    compares = {}
    for tile in range(params.n_tiles):
        if not active >> tile & 1:
            continue
        if modes[tile] not in (MODE_BYPASS, MODE_NORMAL, MODE_ISOLATE):
            raise ValueError("a bypass run needs BYPASS, NORMAL or ISOLATE")
        rows = []
        for pat, stim_row in enumerate(stim):
            for beat, value in enumerate(stim_row):
                wpo = after[tile] if modes[tile] == MODE_BYPASS else 0
                fail = (wpo ^ expected[pat][beat]) & mask[pat][beat] & lanes
                rows.append((pat, beat, fail))
                if modes[tile] == MODE_BYPASS:
                    after[tile] = value & lanes
        compares[tile] = rows
    return compares, after
