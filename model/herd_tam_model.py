"""herd-tam reference model, written from the specification.

Tile next-state and output function of the testbench's behavioural tile,
wrapper boundary register placement and segment stitching, the inward beat
protocol, pattern generation, masking, per-tile diagnosis contexts and the
run-time formula.  Standard library only.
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
    "WSC_SEL": 0x8C,
}

ID_VALUE = 0x48540100

CTRL_START, CTRL_ABORT, CTRL_SOFT_RESET = 1, 2, 4

ST_RUN_BUSY, ST_SER_BUSY, ST_RUN_END, ST_ABORTED = 1, 2, 4, 8
ST_CAUSE_SHIFT, ST_ANY_FAIL, ST_WSC_EXT = 4, 0x40, 0x80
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

    def _stuck(self, kind, index, value):
        for f_kind, f_index, f_value in self.faults:
            if f_kind == kind and f_index == index:
                value = f_value
        return value

    def _read(self, cell):
        kind, index = cell
        if kind == "i":
            return self.win[index]
        if kind == "o":
            return self.wout[index]
        return self._stuck(F_CELL, index, self.x[index])

    def _write(self, cell, value):
        kind, index = cell
        if kind == "i":
            self.win[index] = value
        elif kind == "o":
            self.wout[index] = value
        else:
            self.x[index] = value

    def shift(self, stimulus):
        """One shift beat: returns the tails sampled before the shift."""
        response = 0
        for seg, cells in enumerate(self.segs):
            values = [self._read(cell) for cell in cells]
            response |= values[-1] << seg
            new = [(stimulus >> seg) & 1] + values[:-1]
            for cell, value in zip(cells, new):
                self._write(cell, value)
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

    def compared(self, pat, beat):
        """Lanes compared in shift beat `beat` of pattern `pat` that expect 1."""
        return (self.expected[pat][beat] & self.mask[pat][beat]
                & self.params.lanes)

    def words(self):
        return [word for row in self.records for word in row]

    def context(self, faults):
        """Expected per-tile context of a tile with the given faults."""
        tile = Tile(self.params, self.chains, faults)
        ctx = Context()
        for pat in range(self.pat_count):
            for beat in range(self.shift_beats):
                resp = tile.shift(self.stim[pat][beat])
                fail = ((resp ^ self.expected[pat][beat])
                        & self.mask[pat][beat] & self.params.lanes)
                ctx.merge(pat, beat, fail)
            tile.capture()
        return ctx


class Context:
    """Per-tile diagnosis context (spec: The checker)."""

    def __init__(self):
        self.fail = 0
        self.first_pattern = 0
        self.first_beat = 0
        self.first_mask = 0
        self.fail_union = 0
        self.fail_count = 0

    def merge(self, pat, beat, fail):
        if fail == 0:
            return
        self.fail_count = min(self.fail_count + 1, FAIL_COUNT_MAX)
        self.fail_union |= fail
        if not self.fail:
            self.fail = 1
            self.first_pattern = pat
            self.first_beat = beat
            self.first_mask = fail

    def ctx0(self):
        return ((self.first_pattern & 0xFFFF) | ((self.first_beat & 0xFFF) << 16)
                | (self.fail << 31))

    def ctx1(self):
        return (self.first_mask | (self.fail_union << 8)
                | (self.fail_count << 16))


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
