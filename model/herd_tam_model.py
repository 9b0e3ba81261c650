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


def outward_ring(params, stim, shift_beats, pi_values, wire_faults):
    """Every tile of the ring through an outward run.

    Per pattern: L shift beats (every tile samples its tails, then shifts the
    broadcast stimulus in), one update beat, one capture beat; tile t's
    inputs at the capture are the cascade wires from tile t-1 (tile N-1 for
    tile 0) after every tile's update, and the primary inputs the testbench
    drives on bits CASC_W..n_in-1.  Returns the responses [tile][pattern]
    [beat] and the update-stage values [pattern] of tile 0."""
    n_tiles = params.n_tiles
    tiles = [WbrTile(params) for _ in range(n_tiles)]
    resp = [[] for _ in range(n_tiles)]
    drives = []
    for row in stim:
        rows = [[] for _ in range(n_tiles)]
        for beat in range(shift_beats):
            for tile in range(n_tiles):
                rows[tile].append(tiles[tile].shift(row[beat]))
        for tile in tiles:
            tile.update()
        drives.append(list(tiles[0].upd))
        for tile in range(n_tiles):
            prev = (tile - 1) % n_tiles
            wires = cascade_wires(params, tiles[prev].upd,
                                  wire_faults.get(prev, {}))
            pis = [(pi_values[tile] >> i) & 1
                   for i in range(params.n_in - params.casc_w)]
            tiles[tile].capture(wires + pis)
        for tile in range(n_tiles):
            resp[tile].append(rows[tile])
    return resp, drives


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
        resp, self.drives = outward_ring(params, self.stim, shift_beats,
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

    def contexts(self, wire_faults, mask):
        """Expected context of every active tile with the given wire faults
        ({pair: {wire: kind}}), all tiles at the same primary inputs."""
        params = self.params
        resp, _ = outward_ring(params, self.stim, self.shift_beats,
                               [self.pi_value] * params.n_tiles, wire_faults)
        contexts = {}
        for tile in range(params.n_tiles):
            if not (mask >> tile) & 1:
                continue
            ctx = Context()
            for pat in range(self.pat_count):
                for beat in range(self.shift_beats):
                    fail = ((resp[tile][pat][beat] ^ self.expected[pat][beat])
                            & self.mask[pat][beat] & params.lanes)
                    ctx.merge(pat, beat, fail)
            contexts[tile] = ctx
        return contexts

    def wire_at(self, seg, beat):
        """Cascade wire whose capture leaves on lane `seg` in shift beat
        `beat`, or None (another cell, or masked)."""
        cell = self.geometry.cell_at(seg, beat)
        if cell is None or cell[0] != "i" or cell[1] >= self.params.casc_w:
            return None
        return cell[1]
