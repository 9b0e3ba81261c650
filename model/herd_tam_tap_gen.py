"""Generate the chip-level TAP test's input files from a case file.

Usage: python3 model/herd_tam_tap_gen.py --case tests/cases/<case> --out <rundir>

Everything goes through the TAP's pins: the tester selects the engine's
external WSC source through CTL_ACCESS, loads and reads back every tile's
WIR through WIR_SCAN, programs and starts inward runs, waits for them and
reads the fail map and every tile's diagnosis context; a TRST_N in the middle
of a WIR scan must return every wrapper to NORMAL. The engine's expected
results come from the reference model (model/herd_tam_model.py). Writes
mem.hex and script.hex for $readmemh, and script.txt and expected.txt.
"""

import argparse
import os
import random
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import herd_tam_model as model  # noqa: E402

# Commands of tb/tap/herd_tam_tap_chip_tb.sv.
(C_END, C_CONFIG, C_CHAIN, C_PHASE, C_FAULTCLR, C_FAULT, C_IDCODE, C_CTLWR,
 C_CTLRD, C_CTLPOLL, C_BITS, C_WIRSCAN, C_TRSTSCAN, C_MODESET, C_MODECHK,
 C_WAIT, C_PRINT, C_FLUSH) = range(18)
SCRIPT_CMDS, MEM_WORDS, MAX_BITS = 2048, 8192, 512
R = model.REG


class Chip:
    def __init__(self, case):
        self.case = case
        self.params = model.Params(case.get("n_tiles", 16), case.get("tam_w", 8),
                                   case.get("chain_len", 256),
                                   case.get("tam_latency", 0))
        self.rng = random.Random(case.get("seed", 1))
        self.cells = case.get("cells", self.params.chain_len)
        self.chains = model.balanced_chains(self.params, self.cells)
        self.shift_beats = model.ceil_div(self.cells, self.params.tam_w)
        self.cmds = []
        self.mem = {}
        self.next_word = 0x40
        self.opcodes = [model.OP_NORMAL] * self.params.n_tiles
        self.expected = []
        self.all_tiles = (1 << self.params.n_tiles) - 1

    def add(self, op, a0=0, a1=0, a2=0, a3=0, note=""):
        self.cmds.append((op, a0 & 0xFFFFFFFF, a1 & 0xFFFFFFFF,
                          a2 & 0xFFFFFFFF, a3 & 0xFFFFFFFF, note))

    def wr(self, reg, data, note=""):
        self.add(C_CTLWR, R[reg], data, note=note or f"CTL_ACCESS write {reg}")

    def rd(self, reg, exp, mask=0xFFFFFFFF, note=""):
        self.add(C_CTLRD, R[reg], exp, mask, note=note or f"CTL_ACCESS read {reg}")

    # ------------------------------------------------------------ wrappers
    def wir_scan(self, opcodes, check=True, note="WIR scan"):
        """One chain-long WIR_SCAN: the captured bits are every tile's
        current opcode, the bits shifted in load `opcodes` at Update-DR."""
        n_bits = 4 * self.params.n_tiles
        bits_in = model.wir_bits(self.params, opcodes)
        bits_out = model.wir_bits(self.params, self.opcodes)
        self._bits(bits_in, bits_out)
        self.add(C_WIRSCAN, n_bits, 1 if check else 0, note=note)
        self.opcodes = list(opcodes)

    def _bits(self, bits_in, bits_out):
        for word in range(0, len(bits_in), 32):
            din = sum(b << i for i, b in enumerate(bits_in[word:word + 32]))
            dout = sum(b << i for i, b in enumerate(bits_out[word:word + 32]))
            count = len(bits_in[word:word + 32])
            mask = (1 << count) - 1
            self.add(C_BITS, word // 32, din, dout, mask)

    def mode_check(self, cycles=30):
        for tile, opcode in enumerate(self.opcodes):
            self.add(C_MODESET, tile, model.opcode_mode(opcode))
        self.add(C_MODECHK, cycles, note="port-level mode check")

    # ------------------------------------------------------------ runs
    def patterns(self, pat_count):
        pats = model.PatternSet(self.params, self.chains, self.shift_beats,
                                pat_count, self.rng)
        base = self.next_word
        words = pats.words()
        self.next_word += len(words) + 8
        for index, word in enumerate(words):
            self.mem[base + index] = word
        return pats, base

    def run(self, label, pat_count, mask, faults):
        params = self.params
        pats, base = self.patterns(pat_count)
        self.add(C_PRINT, len(self.cmds), note=label)
        self.add(C_FAULTCLR)
        for tile, flist in sorted(faults.items()):
            for kind, index, value in flist:
                self.add(C_FAULT, tile, kind, index, value,
                         note=f"tile {tile} {model.FAULT_NAMES[kind]} {index} "
                              f"stuck-at-{value}")
        self.wr("PAT_BASE", base * 4)
        self.wr("PAT_COUNT", pat_count)
        self.wr("SHIFT_BEATS", self.shift_beats)
        self.wr("RUN_MODE", 0)
        self.wr("TILE_MASK0", mask & 0xFFFFFFFF)
        self.wr("TILE_MASK1", mask >> 32)
        self.wr("ERROR", model.ERR_ALL, note="clear the error bits")
        self.wr("IRQ_STATUS", 1, note="clear IRQ_STATUS.DONE")
        self.wr("CTRL", model.CTRL_START, note=f"START ({label})")
        self.add(C_CTLPOLL, R["STATUS"], model.ST_RUN_BUSY, 0, 20,
                 note="poll STATUS until the run has ended")
        fail = 0
        contexts = {}
        for tile in range(params.n_tiles):
            if (mask >> tile) & 1:
                ctx = pats.context(faults.get(tile, []))
                contexts[tile] = ctx
                if ctx.fail:
                    fail |= 1 << tile
                self.expected.append(f"{label} tile {tile}: ctx0={ctx.ctx0():08x} "
                                     f"ctx1={ctx.ctx1():08x}")
        status = (model.ST_RUN_END | model.ST_WSC_EXT
                  | (model.ST_ANY_FAIL if fail else 0))
        self.rd("STATUS", status, 0xFF, note="STATUS after the run")
        self.rd("ERROR", 0, model.ERR_ALL, note="no error bit")
        self.rd("IRQ_STATUS", 1, 1, note="DONE")
        self.rd("RUN_CYCLES", params.run_time(pat_count, self.shift_beats),
                note="run time, the specification's formula")
        self.rd("STALL_CYCLES", 0)
        for name, value in (("FAIL", fail), ("DONE", mask), ("ACTIVE", mask),
                            ("ABORT", 0)):
            self.rd(f"{name}_MAP0", value & 0xFFFFFFFF,
                    note=f"{name}_MAP0 against the model")
            if params.n_tiles > 32:
                self.rd(f"{name}_MAP1", value >> 32)
        for tile in range(params.n_tiles):
            ctx = contexts.get(tile, model.Context())
            self.wr("DIAG_INDEX", tile, note=f"context of tile {tile}")
            self.rd("DIAG_CTX0", ctx.ctx0())
            self.rd("DIAG_CTX1", ctx.ctx1())
        self.add(C_FLUSH)

    # ------------------------------------------------------------ output
    def write(self, out_dir):
        os.makedirs(out_dir, exist_ok=True)
        cmds = self.cmds + [(C_END, 0, 0, 0, 0, "end")]
        if len(cmds) > SCRIPT_CMDS:
            sys.exit(f"script of {len(cmds)} commands exceeds {SCRIPT_CMDS}")
        with open(os.path.join(out_dir, "script.hex"), "w") as out:
            for cmd in cmds:
                out.write(" ".join(f"{w:08x}" for w in cmd[:5]) + "\n")
            out.write("00000000 00000000 00000000 00000000 00000000\n"
                      * (SCRIPT_CMDS - len(cmds)))
        with open(os.path.join(out_dir, "script.txt"), "w") as out:
            for index, cmd in enumerate(cmds):
                out.write(f"{index:5d} op={cmd[0]:2d} "
                          + " ".join(f"{w:08x}" for w in cmd[1:5])
                          + f"  {cmd[5]}\n")
        if self.mem and max(self.mem) >= MEM_WORDS:
            sys.exit("pattern memory image exceeds the testbench memory")
        with open(os.path.join(out_dir, "mem.hex"), "w") as out:
            for word in range(MEM_WORDS):
                out.write(f"{self.mem.get(word, 0):08x}\n")
        with open(os.path.join(out_dir, "expected.txt"), "w") as out:
            out.write("\n".join(self.expected) + "\n")


def random_faults(chip, tiles):
    m_cells = sum(chip.chains)
    return {tile: [model.random_fault(chip.params, m_cells, chip.rng)]
            for tile in tiles}


def test_chip(chip):
    params = chip.params
    n_tiles = params.n_tiles
    pat_count = chip.case.get("pat_count", 3)
    if 4 * n_tiles > MAX_BITS:
        sys.exit("WIR chain longer than the testbench's scan buffer")
    chip.add(C_CONFIG, n_tiles, params.tam_w, params.chain_len,
             params.tam_latency | (8 << 8) | (8 << 16) | (4 << 24),
             note="parameters the script assumes")
    for seg, length in enumerate(chip.chains):
        chip.add(C_CHAIN, seg, length, note=f"core chain {seg}")
    chip.add(C_PHASE, chip.case.get("phase_min", 2),
             chip.case.get("phase_max", 2), note="TCK phases in clocks")
    chip.add(C_IDCODE, note="IDCODE after rst_n")
    chip.rd("ID", model.ID_VALUE, note="the engine's ID through CTL_ACCESS")
    chip.rd("WSC_SEL", 0)
    chip.wr("WSC_SEL", 1, note="hand the wrappers' WSC to the TAP")
    chip.rd("WSC_SEL", 1)
    chip.rd("STATUS", model.ST_WSC_EXT, model.ST_WSC_EXT | model.ST_RUN_BUSY
            | model.ST_SER_BUSY)
    # Per-tile opcodes (defined and undefined), read back by the next scan,
    # then INTEST everywhere, read back too.
    choices = [model.OP_NORMAL, model.OP_INTEST, model.OP_EXTEST,
               model.OP_ISOLATE, model.OP_BYPASS] + list(range(4, 15))
    mixed = [choices[(tile + 3) % len(choices)] for tile in range(n_tiles)]
    chip.rng.shuffle(mixed)
    chip.wir_scan(mixed, note="WIR_SCAN: per-tile opcodes, NORMAL read back")
    chip.mode_check()
    chip.wir_scan([model.OP_INTEST] * n_tiles,
                  note="WIR_SCAN: INTEST everywhere, per-tile opcodes read back")
    chip.wir_scan([model.OP_INTEST] * n_tiles, note="WIR_SCAN: INTEST read back")
    chip.mode_check()
    # A run from the pins.
    mask = chip.all_tiles
    faulty = chip.rng.sample(range(n_tiles), min(4, n_tiles - 1))
    chip.run("inward run from the pins", pat_count, mask,
             random_faults(chip, faulty))
    # TRST_N in the middle of a WIR scan that would load EXTEST and BYPASS.
    cut = [model.OP_EXTEST if tile % 2 else model.OP_BYPASS
           for tile in range(n_tiles)]
    bits_in = model.wir_bits(params, cut)
    chip._bits(bits_in, bits_in)
    at_bit = chip.rng.randrange(5, 4 * n_tiles - 5)
    chip.add(C_TRSTSCAN, at_bit, note=f"TRST_N after {at_bit} WIR shifts")
    chip.opcodes = [model.OP_NORMAL] * n_tiles
    chip.mode_check()
    chip.add(C_IDCODE, note="IDCODE after TRST_N")
    chip.rd("WSC_SEL", 1, note="TRST_N does not reset the engine")
    chip.wir_scan([model.OP_INTEST] * n_tiles,
                  note="WIR_SCAN: NORMAL read back after TRST_N, INTEST loaded")
    chip.wir_scan([model.OP_INTEST] * n_tiles, note="WIR_SCAN: INTEST read back")
    chip.mode_check()
    mask2 = chip.all_tiles & ~(1 << chip.rng.randrange(n_tiles))
    faulty2 = chip.rng.sample(range(n_tiles), min(3, n_tiles - 1))
    chip.run("second run after TRST_N", pat_count, mask2,
             random_faults(chip, faulty2))
    chip.wr("WSC_SEL", 0, note="the WSC back to the engine")
    chip.rd("WSC_SEL", 0)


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
    parser.add_argument("--case", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    chip = Chip(read_case(args.case))
    test_chip(chip)
    chip.write(args.out)


if __name__ == "__main__":
    main()
