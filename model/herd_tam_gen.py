"""Generate a top-level test's input files from a case file.

Usage: python3 model/herd_tam_gen.py --case tests/cases/<case> --out <rundir>

Writes, for $readmemh: mem.hex (pattern memory image, word 0 at byte 0) and
script.hex (the testbench's command stream, five words a command, with the
expected values and the fault list in it); and, for people: script.txt,
faults.txt and expected.txt.
"""

import argparse
import os
import random
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import herd_tam_model as model  # noqa: E402

# Testbench commands (tb/top/herd_tam_top_tb.sv decodes the same numbers).
C_END, C_CONFIG, C_TAMSPLIT, C_CHAIN, C_WR, C_RD, C_RDERR, C_WAIT = range(8)
(C_MEMCFG, C_MEMERR, C_MEMHANG, C_FAULTCLR, C_FAULT, C_ARM, C_WAITIRQ,
 C_RUNTIME) = range(8, 16)
(C_WAITIDLE, C_WAITEVENT, C_PINRESET, C_MODESET, C_MODECHK, C_FETCHMARK,
 C_NOFETCH, C_FAILMAP) = range(16, 24)
(C_DIAGCHK, C_FIGURE, C_STROBECHK, C_CASC, C_PRINT, C_SERMARK,
 C_NOSER, C_WRSTNMARK) = range(24, 32)
C_WRSTNCHK, C_AFTEREND = range(32, 34)
(C_PISET, C_STROBEOUT, C_WIREMAP, C_CASCLOC, C_CASCFIG,
 C_OUTCHK) = range(34, 40)
C_EXTACT, C_EXTSCAN, C_EXTWSOCHK = range(40, 43)
# C_EXTSCAN flags: SelectWIR, CaptureWR before, UpdateWR after, check WSO.
EXT_SELECT_WIR, EXT_CAPTURE, EXT_UPDATE, EXT_CHECK = 1, 2, 4, 8

EV_PSHIFT, EV_SSHIFT = 0, 1
RT_EXACT, RT_STALLED, RT_ANY, RT_BOUND = 0, 1, 2, 3
# Array sizes of the testbench; the files are padded to them so that
# $readmemh reads them whole.
SCRIPT_CMDS, MEM_WORDS, MAX_CELLS = 4096, 8192, 512
R = model.REG


class Script:
    def __init__(self):
        self.cmds = []

    def add(self, op, a0=0, a1=0, a2=0, a3=0, note=""):
        self.cmds.append((op, a0 & 0xFFFFFFFF, a1 & 0xFFFFFFFF,
                          a2 & 0xFFFFFFFF, a3 & 0xFFFFFFFF, note))

    def wr(self, reg, data, note=""):
        self.add(C_WR, R[reg], data, note=note or f"write {reg}")

    def rd(self, reg, exp, mask=0xFFFFFFFF, note=""):
        self.add(C_RD, R[reg], exp, mask, note=note or f"read {reg}")

    def write(self, out_dir):
        cmds = self.cmds + [(C_END, 0, 0, 0, 0, "end")]
        if len(cmds) > SCRIPT_CMDS:
            sys.exit(f"script of {len(cmds)} commands exceeds {SCRIPT_CMDS}")
        with open(os.path.join(out_dir, "script.hex"), "w") as hex_file:
            for cmd in cmds:
                hex_file.write(" ".join(f"{w:08x}" for w in cmd[:5]) + "\n")
            # Padding: END commands.
            hex_file.write("00000000 00000000 00000000 00000000 00000000\n"
                           * (SCRIPT_CMDS - len(cmds)))
        with open(os.path.join(out_dir, "script.txt"), "w") as txt:
            for index, cmd in enumerate(self.cmds + [(C_END, 0, 0, 0, 0,
                                                       "end")]):
                txt.write(f"{index:5d} op={cmd[0]:2d} "
                          + " ".join(f"{w:08x}" for w in cmd[1:5])
                          + f"  {cmd[5]}\n")


class Bench:
    """One generated test: parameters, case keys, memory image, script."""

    def __init__(self, case):
        self.case = case
        self.params = model.Params(case.get("n_tiles", 16), case.get("tam_w", 8),
                          case.get("chain_len", 256),
                          case.get("tam_latency", 0), case.get("in_w", 8),
                          case.get("out_w", 8), case.get("casc_w", 4))
        self.rng = random.Random(case.get("seed", 1))
        self.sc = Script()
        self.mem = {}
        self.next_word = case.get("pat_base_word", 0x40)
        self.cells = case.get("cells", self.params.chain_len)
        self.chains = model.balanced_chains(self.params, self.cells)
        self.shift_beats = model.ceil_div(self.cells, self.params.tam_w)
        if sum(self.chains) > MAX_CELLS:
            sys.exit(f"core chains exceed the tile model's {MAX_CELLS} cells")
        self.faults_txt = []
        self.expected_txt = []
        self.status = 0  # STATUS after the last run (bits 6:0)
        self.maps = {"FAIL": 0, "ABORT": 0, "DONE": 0, "ACTIVE": 0}
        self.all_tiles = (1 << self.params.n_tiles) - 1
        self.modes = [model.MODE_NORMAL] * self.params.n_tiles
        self.opcodes = [model.OP_NORMAL] * self.params.n_tiles
        self.errors = 0
        self.lat = (1, 1, 0)
        # STATUS.WSC_EXT while the external WSC source is selected.
        self.wsc_ext = 0

    # ---------------------------------------------------------------- setup
    def header(self):
        params = self.params
        self.sc.add(C_CONFIG, params.n_tiles, params.tam_w, params.chain_len,
                    params.tam_latency | (params.in_w << 8) | (params.out_w << 16)
                    | (params.casc_w << 24), note="parameters the script assumes")
        self.sc.add(C_TAMSPLIT, self.case.get("tam_fwd", 0),
                    note="TAM latency flops on the forward path")
        for seg, length in enumerate(self.chains):
            self.sc.add(C_CHAIN, seg, length, note=f"core chain {seg}")
        self.memcfg(1, 1, 0)

    def memcfg(self, lat_min, lat_max, stall):
        self.lat = (lat_min, lat_max, stall)
        self.sc.add(C_MEMCFG, lat_min, lat_max, stall,
                    note=f"pattern slave latency {lat_min}..{lat_max}, "
                         f"stall {stall}%")

    def alloc(self, words):
        base = self.next_word
        self.next_word += words + 8
        return base

    # ---------------------------------------------------------------- serial
    def ser(self, op, din=0, length=32, target_dr=0, capture=0, update=0,
            opcode=0, note=""):
        if op == model.SER_SCAN:
            self.sc.wr("SER_DIN", din)
        cmd = (op | (target_dr << 2) | (capture << 3) | (update << 4)
               | (((length - 1) & 0x1F) << 8) | ((opcode & 0xF) << 16))
        self.sc.wr("SER_CMD", cmd, note=note or "serial command")
        self.sc.add(C_WAITIDLE, 2000, note="wait for the serial command")

    def broadcast(self, opcode):
        self.ser(model.SER_WIR_BCAST, opcode=opcode,
                 note=f"broadcast WIR opcode {opcode:x}")
        self.opcodes = [opcode] * self.params.n_tiles
        self.modes = [model.opcode_mode(opcode)] * self.params.n_tiles

    def wir_scan(self, opcodes, readback):
        """Chain-long WIR scan in commands of up to 32 bits, UPDATE on the
        last.  With readback, CaptureWR before the first and the received
        bits checked against the current opcodes."""
        bits_in = model.wir_bits(self.params, opcodes)
        bits_out = model.wir_bits(self.params, self.opcodes)
        parts_in = model.chunks(bits_in)
        parts_out = model.chunks(bits_out)
        for index, ((din, length), (dout, _)) in enumerate(zip(parts_in,
                                                               parts_out)):
            last = index == len(parts_in) - 1
            self.ser(model.SER_SCAN, din=din, length=length, target_dr=0,
                     capture=1 if (readback and index == 0) else 0,
                     update=1 if last else 0,
                     note=f"WIR scan part {index}")
            if readback:
                self.sc.rd("SER_DOUT", dout,
                           note=f"WIR readback part {index}")
        self.opcodes = list(opcodes)
        self.modes = [model.opcode_mode(op) for op in opcodes]

    def readback(self):
        self.wir_scan(self.opcodes, readback=True)

    def mode_check(self, cycles=40):
        for tile, mode in enumerate(self.modes):
            self.sc.add(C_MODESET, tile, mode)
        self.sc.add(C_MODECHK, cycles, note="port-level mode check")

    # ---------------------------------------------------------------- runs
    def program(self, base_word, pat_count, mask, shift_beats=None,
                timeout=0, outward=False):
        self.sc.wr("PAT_BASE", base_word * 4)
        self.sc.wr("PAT_COUNT", pat_count)
        self.sc.wr("SHIFT_BEATS", self.shift_beats if shift_beats is None
                   else shift_beats)
        self.sc.wr("RUN_MODE", 1 if outward else 0)
        self.sc.wr("TILE_MASK0", mask & 0xFFFFFFFF)
        self.sc.wr("TILE_MASK1", mask >> 32)
        self.sc.wr("FETCH_TIMEOUT", timeout)
        self.sc.wr("ERROR", model.ERR_ALL, note="clear the error bits")
        self.sc.wr("IRQ_STATUS", 1, note="clear IRQ_STATUS.DONE")
        self.sc.wr("IRQ_EN", 1, note="interrupt on DONE")

    def make_patterns(self, pat_count, directed=False, mask_drop=0.0,
                      mask_ones=False, accept=None):
        """A pattern set in memory; with accept, drawn again until
        accept(pats) holds."""
        for _ in range(100):
            pats = model.PatternSet(self.params, self.chains, self.shift_beats,
                                    pat_count, self.rng, directed=directed,
                                    mask_drop=mask_drop, mask_ones=mask_ones)
            if accept is None or accept(pats):
                break
        else:
            sys.exit("no pattern set meets the case's condition")
        base = self.alloc(len(pats.words()))
        for index, word in enumerate(pats.words()):
            self.mem[base + index] = word
        return pats, base

    def inject(self, faults):
        self.sc.add(C_FAULTCLR, note="clear every tile fault")
        for tile, flist in sorted(faults.items()):
            for kind, index, value in flist:
                self.sc.add(C_FAULT, tile, kind, index, value,
                            note=f"tile {tile} {model.FAULT_NAMES[kind]} "
                                 f"{index} stuck-at-{value}")

    def start(self, note="START"):
        self.sc.add(C_ARM, note="arm the run-time monitor")
        self.sc.wr("CTRL", model.CTRL_START, note=note)

    def check_maps(self, fail, abort, done, active):
        self.sc.add(C_FAILMAP, fail & 0xFFFFFFFF, fail >> 32,
                    note="FAIL_MAP against the model")
        for name, value in (("ABORT", abort), ("DONE", done),
                            ("ACTIVE", active)):
            self.sc.rd(f"{name}_MAP0", value & 0xFFFFFFFF)
            self.sc.rd(f"{name}_MAP1", value >> 32)
        self.maps = {"FAIL": fail, "ABORT": abort, "DONE": done,
                     "ACTIVE": active}

    def check_contexts(self, contexts, campaign_tiles=()):
        for tile in range(self.params.n_tiles):
            ctx = contexts.get(tile, model.Context())
            flags = 1 if tile in campaign_tiles else 0
            self.sc.add(C_DIAGCHK, tile, ctx.ctx0(), ctx.ctx1(), flags,
                        note=f"context of tile {tile}")

    def run(self, pat_count, mask, faults=None, timing=RT_EXACT,
            directed=False, mask_drop=0.0, campaign=False, during=None,
            expect_error=0, label="run", figure=False, patterns=None):
        """A complete inward run, checked against the model."""
        faults = faults or {}
        if patterns is None:
            patterns = self.make_patterns(pat_count, directed, mask_drop)
        pats, base = patterns
        self.sc.add(C_PRINT, len(self.sc.cmds), note=label)
        self.program(base, pat_count, mask)
        self.inject(faults)
        self.start()
        if during:
            during(self)
        expected = self.params.run_time(pat_count, self.shift_beats)
        self.sc.add(C_WAITIRQ, 4 * expected + 4000, note="wait for DONE")
        if timing is not None:
            # Bit 4 of the mode asks for FIGURE lines.
            self.sc.add(C_RUNTIME, expected, timing | (16 if figure else 0),
                        self.lat[1], self.lat[2], note=f"run time {expected}")
        contexts = {}
        fail = 0
        for tile in range(self.params.n_tiles):
            if not (mask >> tile) & 1:
                continue
            ctx = pats.context(faults.get(tile, []))
            contexts[tile] = ctx
            if ctx.fail:
                fail |= 1 << tile
            self.expected_txt.append(
                f"{label} tile {tile}: ctx0={ctx.ctx0():08x} "
                f"ctx1={ctx.ctx1():08x} faults={faults.get(tile, [])}")
        for tile, flist in faults.items():
            for fault in flist:
                self.faults_txt.append(
                    f"{label} tile {tile} active={(mask >> tile) & 1} "
                    f"{model.FAULT_NAMES[fault[0]]} index={fault[1]} "
                    f"stuck-at-{fault[2]} detected="
                    f"{contexts.get(tile, model.Context()).fail}")
        status = (model.ST_RUN_END | (model.ST_ANY_FAIL if fail else 0)
                  | self.wsc_ext)
        self.sc.rd("STATUS", status, 0xFF, note="STATUS after the run")
        self.status = status
        self.sc.rd("ERROR", expect_error, model.ERR_ALL)
        self.sc.rd("IRQ_STATUS", 1, 1)
        self.check_maps(fail, 0, mask, mask)
        self.sc.add(C_STROBECHK, pat_count, self.shift_beats,
                    mask & 0xFFFFFFFF, mask >> 32,
                    note="strobes per tile")
        self.check_contexts(contexts,
                            campaign_tiles=faults.keys() if campaign else ())
        return contexts

    def outward_patterns(self, pat_count, pi_value):
        """An outward pattern set in memory that detects every single stuck
        or swapped cascade wire."""
        _, shift_beats = model.wbr_length(self.params)
        for _ in range(100):
            pats = model.OutwardPatternSet(self.params, shift_beats, pat_count,
                                           self.rng, pi_value)
            if pats.covers_every_wire_fault():
                break
        else:
            sys.exit("no outward pattern set covers every cascade wire")
        base = self.alloc(len(pats.words()))
        for index, word in enumerate(pats.words()):
            self.mem[base + index] = word
        return pats, base

    def outward_run(self, pat_count, mask, wire_faults=None, label="outward",
                    figure=False, locate=None, pi_value=None):
        """A complete outward run over the cascade ring, checked against the
        model; wire_faults is {pair: {wire: kind}}.  With locate = (pair,
        wires), the testbench maps the reported first failure back to a tile
        pair and wires and counts the fault located when they match."""
        params = self.params
        sc = self.sc
        wire_faults = wire_faults or {}
        if pi_value is None:
            pi_value = self.rng.getrandbits(params.n_in - params.casc_w)
        pats, base = self.outward_patterns(pat_count, pi_value)
        shift_beats = pats.shift_beats
        sc.add(C_PRINT, len(sc.cmds), note=label)
        self.program(base, pat_count, mask, shift_beats=shift_beats,
                     outward=True)
        self.inject({})
        sc.add(C_PISET, pi_value, 1,
               note=f"primary inputs of every tile 0x{pi_value:x}, held")
        for pair, wires in sorted(wire_faults.items()):
            for wire, kind in sorted(wires.items()):
                sc.add(C_CASC, pair, wire, kind,
                       note=f"pair {pair}->{(pair + 1) % params.n_tiles} wire "
                            f"{wire} {model.WIRE_FAULT_NAMES[kind]}")
        self.start(note=f"START ({label})")
        expected = params.run_time(pat_count, shift_beats, outward=True)
        sc.add(C_WAITIRQ, 4 * expected + 4000, note="wait for DONE")
        sc.add(C_RUNTIME, expected, RT_EXACT | (16 if figure else 0),
               self.lat[1], self.lat[2], note=f"outward run time {expected}")
        contexts = pats.contexts(wire_faults, mask)
        fail = 0
        for tile, ctx in contexts.items():
            if ctx.fail:
                fail |= 1 << tile
            self.expected_txt.append(
                f"{label} tile {tile}: ctx0={ctx.ctx0():08x} "
                f"ctx1={ctx.ctx1():08x}")
        for pair, wires in sorted(wire_faults.items()):
            receiver = (pair + 1) % params.n_tiles
            for wire, kind in sorted(wires.items()):
                self.faults_txt.append(
                    f"{label} pair {pair}->{receiver} wire {wire} "
                    f"{model.WIRE_FAULT_NAMES[kind]} detected="
                    f"{contexts.get(receiver, model.Context()).fail}")
        status = model.ST_RUN_END | (model.ST_ANY_FAIL if fail else 0)
        sc.rd("STATUS", status, 0xFF, note="STATUS after the outward run")
        self.status = status
        sc.rd("ERROR", 0, model.ERR_ALL)
        sc.rd("IRQ_STATUS", 1, 1)
        self.check_maps(fail, 0, mask, mask)
        sc.add(C_STROBEOUT, pat_count, shift_beats, mask & 0xFFFFFFFF,
               mask >> 32, note="outward strobes per tile")
        # After the last update beat every active tile drives the last
        # pattern's load on its outputs (the ring's fault is after them).
        drive = sum(bit << k for k, bit in enumerate(pats.drives[-1]))
        for tile in range(params.n_tiles):
            if (mask >> tile) & 1:
                sc.add(C_OUTCHK, tile, drive, (1 << params.n_out) - 1,
                       note=f"tile {tile} outputs from its update stages")
        self.check_contexts(contexts)
        if locate is not None:
            pair, wires = locate
            sc.add(C_CASCLOC, pair, wires, note=f"locate the fault of pair {pair}")
        for pair, wires in sorted(wire_faults.items()):
            for wire in sorted(wires):
                sc.add(C_CASC, pair, wire, model.W_NONE, note="clear the wire")
        return pats, contexts

    def aborted_run(self, pat_count, mask, cause, error, arm, fail_addr=None,
                    label="aborted run", timeout=0):
        """A fault-free run that ends in an abort."""
        pats, base = self.make_patterns(pat_count)
        self.sc.add(C_PRINT, len(self.sc.cmds), note=label)
        self.program(base, pat_count, mask, timeout=timeout)
        self.inject({})
        arm(self, base)
        self.start()
        expected = self.params.run_time(pat_count, self.shift_beats)
        if cause == model.CAUSE_SOFTWARE:
            self.sc.add(C_WAIT, expected // 3, note="let the run go")
            self.sc.wr("CTRL", model.CTRL_ABORT, note="software abort")
        self.sc.add(C_WAITIRQ, 4 * expected + 4000, note="wait for the end")
        status = model.ST_RUN_END | model.ST_ABORTED | (cause << model.ST_CAUSE_SHIFT)
        self.sc.rd("STATUS", status, 0xFF, note="STATUS after the abort")
        self.status = status
        self.sc.rd("ERROR", error, model.ERR_ALL)
        if fail_addr is not None:
            self.sc.rd("FAIL_ADDR", fail_addr)
        self.sc.rd("IRQ_STATUS", 1, 1)
        self.check_maps(0, mask, 0, mask)
        return base

    def soft_reset_run(self, label, pat_count, pattern, beat, tile,
                       window_cmd=None):
        """A fault-free inward run cut by CTRL.SOFT_RESET about when the slot
        of `tile` in shift beat `beat` of pattern `pattern` issues.  Only lanes
        that expect 1 are compared, so a slot sampled after its wrapper left
        INTEST (WPO 0) would fail.  The run is aborted (cause software): no
        tile fails, every active tile is aborted, WRSTN comes after the end
        edge and every wrapper is NORMAL afterwards.  SER_BUSY reads 1 behind
        the SOFT_RESET; window_cmd ("ser" or "start") is written after the end
        edge, before the WRSTN pulse has ended, and is refused as busy."""
        params = self.params
        sc = self.sc
        n_tiles = params.n_tiles
        slot = (pattern * (self.shift_beats + 1) + beat) * n_tiles + tile
        # The bench takes the SOFT_RESET 3 or 4 clocks after the wait (first
        # shift seen, then WAIT): the slots around it must compare something.
        near = [slot + delta for delta in range(-3, 4)]

        def compares(pats):
            for k in near:
                pat, rest = divmod(k, n_tiles * (self.shift_beats + 1))
                bt = rest // n_tiles
                if pat < 1 or bt >= self.shift_beats or not pats.compared(pat, bt):
                    return False
            return True
        pats, base = self.make_patterns(pat_count, mask_ones=True,
                                        accept=compares)
        all_tiles = self.all_tiles
        sc.add(C_PRINT, len(sc.cmds), note=label)
        self.program(base, pat_count, all_tiles)
        self.inject({})
        self.start(note=f"START, to be cut by a soft reset ({label})")
        sc.add(C_WAITEVENT, EV_PSHIFT, 10000, note="wait for the first shift")
        sc.add(C_WAIT, slot - 3, note=f"up to slot {slot}")
        sc.add(C_WRSTNMARK, note="count WRSTN clocks from here")
        sc.wr("CTRL", model.CTRL_SOFT_RESET, note="soft reset mid-run")
        sc.rd("STATUS", model.ST_RUN_BUSY | model.ST_SER_BUSY,
              model.ST_RUN_BUSY | model.ST_SER_BUSY,
              note="run still draining, SER_BUSY from the SOFT_RESET")
        error = 0
        if window_cmd is not None:
            sc.add(C_WAIT, 2, note="past the run's end edge")
            if window_cmd == "ser":
                sc.wr("SER_CMD", model.SER_WIR_BCAST | (model.OP_BYPASS << 16),
                      note="WIR broadcast before the WRSTN pulse has ended")
                error = model.ERR_SER_REFUSED
            else:
                sc.wr("CTRL", model.CTRL_START,
                      note="START before the WRSTN pulse has ended")
                error = model.ERR_START_BUSY
        sc.add(C_WAITIRQ, 10000)
        sc.add(C_WAITIDLE, 2000)
        sc.add(C_WRSTNCHK, model.WRSTN_CLOCKS, 3,
               note="WRSTN after the end edge, one pulse")
        if window_cmd is not None:
            sc.add(C_AFTEREND, R["SER_CMD"] if window_cmd == "ser" else R["CTRL"],
                   note="the command fell between the end edge and WRSTN's end")
        status = (model.ST_RUN_END | model.ST_ABORTED
                  | (model.CAUSE_SOFTWARE << model.ST_CAUSE_SHIFT))
        sc.rd("STATUS", status, 0xFF, note="aborted by the soft reset")
        self.status = status
        sc.rd("ERROR", error, model.ERR_ALL,
              note="only the refused command's error bit")
        sc.wr("ERROR", model.ERR_ALL)
        sc.rd("IRQ_STATUS", 1, 1)
        self.check_maps(0, all_tiles, 0, all_tiles)
        self.check_contexts({})
        self.opcodes = [model.OP_NORMAL] * n_tiles
        self.modes = [model.MODE_NORMAL] * n_tiles
        self.readback()
        self.mode_check(40)

    def refused_start(self, label, pat_count, mask, shift_beats=None):
        """START with an illegal configuration: error bit, nothing runs,
        nothing changes."""
        pats, base = self.make_patterns(max(pat_count, 1))
        self.sc.add(C_PRINT, len(self.sc.cmds), note=label)
        self.program(base, pat_count, mask, shift_beats=shift_beats)
        self.sc.add(C_FETCHMARK)
        self.start(note=f"START with {label}")
        self.sc.add(C_WAIT, 60)
        self.sc.add(C_NOFETCH, note="no fetch after a refused START")
        self.sc.rd("ERROR", model.ERR_START_CONFIG, model.ERR_ALL)
        self.sc.rd("STATUS", self.status, 0xFF, note="status unchanged")
        self.sc.rd("IRQ_STATUS", 0, 1, note="no run end")
        maps = self.maps
        self.check_maps(maps["FAIL"], maps["ABORT"], maps["DONE"],
                        maps["ACTIVE"])
        self.sc.add(C_STROBECHK, 0, 0, 0, 0, note="no strobe")

    def pin_reset(self):
        self.sc.add(C_PINRESET, 4, note="pin reset")
        self.opcodes = [model.OP_NORMAL] * self.params.n_tiles
        self.modes = [model.MODE_NORMAL] * self.params.n_tiles
        self.status = 0
        self.maps = {"FAIL": 0, "ABORT": 0, "DONE": 0, "ACTIVE": 0}
        self.sc.rd("STATUS", 0, note="STATUS at reset")
        self.sc.rd("ERROR", 0)
        self.sc.rd("PAT_COUNT", 0)
        self.sc.rd("TILE_MASK0", 0)

    def random_faults(self, tiles):
        tile_model = model.Tile(self.params, self.chains)
        return {tile: [model.random_fault(self.params, tile_model.m_cells, self.rng)]
                for tile in tiles}

    def write(self, out_dir):
        os.makedirs(out_dir, exist_ok=True)
        self.sc.write(out_dir)
        top = MEM_WORDS
        if self.mem and max(self.mem) >= MEM_WORDS:
            sys.exit("pattern memory image exceeds the testbench memory")
        with open(os.path.join(out_dir, "mem.hex"), "w") as mem_file:
            for word in range(top):
                mem_file.write(f"{self.mem.get(word, 0):08x}\n")
        with open(os.path.join(out_dir, "faults.txt"), "w") as txt:
            txt.write("\n".join(self.faults_txt) + "\n")
        with open(os.path.join(out_dir, "expected.txt"), "w") as txt:
            txt.write("\n".join(self.expected_txt) + "\n")


# --------------------------------------------------------------------- tests
def test_wir(bench):
    params = bench.params
    sc = bench.sc
    sc.rd("ID", model.ID_VALUE)
    sc.rd("CONFIG", params.n_tiles | (params.tam_w << 8) | (params.tam_latency << 12)
          | (params.chain_len << 16))
    sc.rd("SHIFT_BEATS", model.ceil_div(params.chain_len, params.tam_w))
    sc.add(C_RDERR, 0x1C, 0, 0, note="unmapped offset answers ERR")
    sc.add(C_RDERR, 0xFC, 1, 0x1234, note="unmapped write answers ERR")
    sc.wr("ID", 0, note="write to a read-only register is ignored")
    sc.rd("ID", model.ID_VALUE)
    # Out of reset every wrapper is NORMAL and transparent.
    bench.readback()
    bench.mode_check(60)
    # NORMAL data-register chain: N WBY flops, capture 0.
    din = bench.rng.getrandbits(32)
    length = 32
    dout = 0
    for shift in range(length):
        if shift >= params.n_tiles:
            dout |= ((din >> (shift - params.n_tiles)) & 1) << shift
    bench.ser(model.SER_SCAN, din=din, length=length, target_dr=1, capture=1,
              note="WBY chain scan")
    sc.rd("SER_DOUT", dout, note="WBY chain: N captured zeros then WSI")
    # Broadcast INTEST and read every tile's instruction back.
    bench.broadcast(model.OP_INTEST)
    bench.readback()
    bench.mode_check()
    # Per-tile opcodes by raw scans, including undefined ones.
    choices = [model.OP_NORMAL, model.OP_INTEST, model.OP_EXTEST, model.OP_ISOLATE,
               model.OP_BYPASS] + list(range(4, 15))
    for rnd in range(2):
        opcodes = [choices[(tile + 5 * rnd) % len(choices)]
                   if tile < len(choices) else bench.rng.choice(choices)
                   for tile in range(params.n_tiles)]
        bench.rng.shuffle(opcodes)
        bench.wir_scan(opcodes, readback=False)
        bench.readback()
        bench.mode_check()
    # A short scan without UPDATE leaves every mode alone.
    bench.ser(model.SER_SCAN, din=0xFFFFFFFF, length=8, target_dr=0,
              note="WIR shift without update")
    bench.mode_check(20)
    bench.wir_scan(bench.opcodes, readback=False)
    # Broadcast BYPASS, then NORMAL: transparency.
    bench.broadcast(model.OP_BYPASS)
    bench.readback()
    bench.mode_check()
    bench.broadcast(model.OP_NORMAL)
    bench.readback()
    bench.mode_check(100)
    # Wrapper reset command returns every wrapper to NORMAL.
    bench.broadcast(model.OP_ISOLATE)
    bench.mode_check(20)
    bench.ser(model.SER_RESET, note="wrapper reset")
    bench.opcodes = [model.OP_NORMAL] * params.n_tiles
    bench.modes = [model.MODE_NORMAL] * params.n_tiles
    bench.readback()
    bench.mode_check(60)
    # OP 3 is refused; ERROR is write-one-to-clear.
    sc.wr("SER_CMD", 3, note="reserved serial OP")
    sc.add(C_WAIT, 10)
    sc.rd("ERROR", model.ERR_SER_REFUSED, model.ERR_ALL)
    sc.wr("ERROR", model.ERR_START_BUSY, note="clearing another bit keeps it")
    sc.rd("ERROR", model.ERR_SER_REFUSED, model.ERR_ALL)
    sc.wr("ERROR", model.ERR_SER_REFUSED)
    sc.rd("ERROR", 0, model.ERR_ALL)
    bench.mode_check(20)
    # External WSC source: the engine's serial commands are refused while it
    # is selected; switching is refused while a serial command is busy.
    sc.wr("WSC_SEL", 1, note="hand the WSC to the external source")
    sc.rd("STATUS", model.ST_WSC_EXT, model.ST_WSC_EXT | model.ST_SER_BUSY)
    sc.add(C_SERMARK)
    sc.wr("SER_CMD", model.SER_WIR_BCAST | (model.OP_BYPASS << 16),
          note="serial command with the external WSC selected")
    sc.add(C_WAIT, 4 * params.n_tiles + 8)
    sc.add(C_NOSER, note="the refused command shifted nothing")
    sc.rd("ERROR", model.ERR_SER_REFUSED, model.ERR_ALL)
    sc.wr("WSC_SEL", 0)
    sc.rd("STATUS", 0, model.ST_WSC_EXT)
    sc.wr("ERROR", model.ERR_ALL)
    sc.wr("SER_CMD", model.SER_WIR_BCAST | (model.OP_NORMAL << 16),
          note="a long serial command")
    sc.wr("WSC_SEL", 1, note="switch while busy")
    sc.add(C_WAITIDLE, 2000)
    sc.rd("WSC_SEL", 0, 1, note="the switch was refused")
    sc.rd("ERROR", model.ERR_WSC_SEL_REFUSED, model.ERR_ALL)
    sc.wr("ERROR", model.ERR_ALL)
    bench.readback()
    bench.mode_check(20)


def test_inward(bench):
    params = bench.params
    pat_count = bench.case.get("pat_count", 6)
    bench.broadcast(model.OP_INTEST)
    bench.readback()
    inactive = [3, params.n_tiles - 4]
    mask = bench.all_tiles
    for tile in inactive:
        mask &= ~(1 << tile)
    # A fault on an inactive tile is never tested.
    bench.run(pat_count, mask, faults=bench.random_faults([3]),
              label="inward run, two tiles inactive")
    bench.run(pat_count, bench.all_tiles, directed=True, mask_drop=0.1,
              label="inward run, directed patterns, dropped mask bits")
    bench.run(pat_count, bench.all_tiles, label="inward run, every tile")
    bench.readback()


def test_campaign(bench):
    params = bench.params
    total = bench.case.get("faults", 200)
    per_run = bench.case.get("faulty_per_run", params.n_tiles - 4)
    pat_count = bench.case.get("pat_count", 10)
    bench.broadcast(model.OP_INTEST)
    # With many short runs one pattern set serves them all.
    shared = (bench.make_patterns(pat_count)
              if bench.case.get("share_patterns", 0) else None)
    run_index = 0
    while total > 0:
        count = min(per_run, total)
        tiles = bench.rng.sample(range(params.n_tiles), count)
        faults = bench.random_faults(tiles)
        bench.run(pat_count, bench.all_tiles, faults=faults, campaign=True,
                  label=f"campaign run {run_index}", patterns=shared)
        total -= count
        run_index += 1
    bench.sc.add(C_FIGURE, bench.case.get("target_pct", 95),
                 note="campaign figure")


def test_runtime(bench):
    params = bench.params
    pat_count = bench.case.get("pat_count", 3)
    bench.broadcast(model.OP_INTEST)
    bound = params.n_tiles - 2
    faults = bench.random_faults([1, params.n_tiles - 2])
    cases = [(1, 1, 0, RT_EXACT), (bound, bound, 0, RT_EXACT),
             (1, max(1, bound // 2), 20, RT_BOUND),
             (params.n_tiles + 8, params.n_tiles + 8, 0, RT_STALLED)]
    for lat_min, lat_max, stall, mode in cases:
        bench.memcfg(lat_min, lat_max, stall)
        bench.run(pat_count, bench.all_tiles, faults=faults, timing=mode,
                  figure=True, label=f"run time, latency {lat_min}..{lat_max}, "
                        f"stall {stall}%")
    bench.memcfg(1, 1, 0)


def test_corner(bench):
    params = bench.params
    sc = bench.sc
    pat_count = bench.case.get("pat_count", 4)
    lat = bench.case.get("latency", 2)
    stall = bench.case.get("stall_pct", 30)
    all_tiles = bench.all_tiles
    two = [0, params.n_tiles - 1]
    bench.broadcast(model.OP_INTEST)
    bench.readback()
    # Wait-stated slave at the latency bound: exact; with STALL: counted.
    bench.memcfg(lat, lat, 0)
    bench.run(pat_count, all_tiles, faults=bench.random_faults(two),
              figure=True, label="slave at the latency bound")
    bench.memcfg(1, lat, stall)
    bench.run(pat_count, all_tiles, faults=bench.random_faults(two),
              timing=RT_BOUND, figure=True,
              label="wait-stated slave with STALL")
    bench.memcfg(lat, lat, 0)

    # A WIR write mid-run is refused; the run's result stands.
    def wir_mid_run(bench):
        sc.add(C_WAIT, 100)
        sc.rd("STATUS", model.ST_RUN_BUSY, model.ST_RUN_BUSY | model.ST_RUN_END,
              note="busy, RUN_END cleared by START")
        sc.rd("DIAG_CTX0", 0, note="the window reads 0 while busy")
        sc.rd("DIAG_CTX1", 0)
        sc.wr("SER_DIN", 0)
        sc.wr("SER_CMD", model.SER_WIR_BCAST | (model.OP_BYPASS << 16),
              note="WIR broadcast while busy")
        sc.add(C_SERMARK, note="count serial shifts from here")
        sc.wr("SER_CMD", model.SER_SCAN | (15 << 8), note="WIR scan while busy")
        sc.wr("SER_CMD", model.SER_RESET, note="wrapper reset while busy")
        sc.add(C_WAIT, 80)
        sc.add(C_NOSER, note="nothing shifted, WRSTN not pulsed")
    bench.run(pat_count, all_tiles, faults=bench.random_faults([1]),
              during=wir_mid_run, expect_error=model.ERR_SER_REFUSED,
              label="WIR write mid-run")
    bench.readback()

    # START while busy: error bit, the run goes on unchanged.
    def start_busy(bench):
        sc.add(C_WAIT, 50)
        sc.wr("CTRL", model.CTRL_START, note="START while busy")
    bench.run(pat_count, all_tiles, faults=bench.random_faults([2]),
              during=start_busy, expect_error=model.ERR_START_BUSY,
              label="START while busy")

    # ERR on a fetch.
    def arm_err(bench, base):
        addr = 4 * (base + 2 * bench.shift_beats + 3)
        sc.add(C_MEMERR, 1, addr, note="ERR on a mid-run record")
        bench.err_addr = addr
    bench.err_addr = 0
    base = bench.aborted_run(pat_count, all_tiles, model.CAUSE_FETCH, model.ERR_FETCH,
                             arm_err, label="ERR on a fetch")
    sc.rd("FAIL_ADDR", 4 * (base + 2 * bench.shift_beats + 3))
    sc.add(C_MEMERR, 0, 0)

    # Fetch timeout.
    def arm_hang(bench, base):
        sc.add(C_MEMHANG, 1, 4 * (base + bench.shift_beats + 1),
               note="no answer to a mid-run record")
    base = bench.aborted_run(pat_count, all_tiles, model.CAUSE_TIMEOUT,
                             model.ERR_TIMEOUT, arm_hang, timeout=40,
                             label="fetch timeout")
    sc.rd("FAIL_ADDR", 4 * (base + bench.shift_beats + 1))
    sc.add(C_MEMHANG, 0, 0)

    # Software abort.
    bench.aborted_run(pat_count, all_tiles & ~2, model.CAUSE_SOFTWARE, 0,
                      lambda bench, base: None, label="software abort")

    # Refused STARTs.
    bench.refused_start("an empty tile mask", pat_count, 0)
    bench.refused_start("a zero pattern count", 0, all_tiles)
    bench.refused_start("zero shift beats", pat_count, all_tiles,
                        shift_beats=0)

    # A correct run after the aborts.
    bench.run(pat_count, all_tiles, faults=bench.random_faults([1, 2]),
              label="run after the aborts")

    # Pin reset in the middle of a parallel shift.
    pats, base = bench.make_patterns(pat_count)
    bench.program(base, pat_count, all_tiles)
    bench.start(note="START, to be cut by a pin reset")
    sc.add(C_WAITEVENT, EV_PSHIFT, 10000, note="wait for a parallel shift")
    sc.add(C_WAIT, 3 * params.n_tiles + 1)
    bench.pin_reset()
    bench.readback()
    bench.mode_check(40)
    bench.memcfg(lat, lat, 0)
    bench.broadcast(model.OP_INTEST)
    bench.run(pat_count, all_tiles, faults=bench.random_faults([0, 3]),
              label="run after a reset in a parallel shift")

    # Pin reset in the middle of a serial shift (INTEST to BYPASS).
    cmd = model.SER_WIR_BCAST | (model.OP_BYPASS << 16)
    sc.wr("SER_CMD", cmd, note="broadcast BYPASS, to be cut by a pin reset")
    sc.add(C_WAITEVENT, EV_SSHIFT, 1000, note="wait for a serial shift")
    sc.add(C_WAIT, 5)
    bench.pin_reset()
    bench.readback()
    bench.mode_check(40)
    bench.memcfg(lat, lat, 0)
    bench.broadcast(model.OP_INTEST)
    bench.run(pat_count, all_tiles, faults=bench.random_faults([1, 2]),
              label="run after a reset in a serial shift")

    # Soft reset in the middle of a run: aborted, every wrapper NORMAL,
    # registers kept.
    def arm_none(bench, base):
        pass
    pats, base = bench.make_patterns(pat_count)
    bench.program(base, pat_count, all_tiles)
    bench.inject({})
    bench.start(note="START, to be cut by a soft reset")
    sc.add(C_WAITEVENT, EV_PSHIFT, 10000)
    sc.add(C_WAIT, 2 * params.n_tiles + 3)
    sc.wr("CTRL", model.CTRL_SOFT_RESET, note="soft reset mid-run")
    sc.add(C_WAITIRQ, 10000)
    sc.add(C_WAITIDLE, 2000)
    status = (model.ST_RUN_END | model.ST_ABORTED
              | (model.CAUSE_SOFTWARE << model.ST_CAUSE_SHIFT))
    sc.rd("STATUS", status, 0xFF, note="aborted by the soft reset")
    sc.rd("ERROR", 0, model.ERR_ALL, note="a soft reset sets no error bit")
    sc.rd("PAT_COUNT", pat_count, note="registers keep their values")
    sc.rd("ABORT_MAP0", all_tiles & 0xFFFFFFFF)
    sc.rd("DONE_MAP0", 0)
    bench.opcodes = [model.OP_NORMAL] * params.n_tiles
    bench.modes = [model.MODE_NORMAL] * params.n_tiles
    bench.readback()
    bench.mode_check(40)
    bench.broadcast(model.OP_INTEST)
    bench.run(pat_count, all_tiles, faults=bench.random_faults([0]),
              label="run after a soft reset")

    # Soft reset late in a run, over patterns that compare only lanes
    # expecting 1: the slots in flight are sampled before WRSTN, and a
    # SER_CMD or START after the end edge but before WRSTN's end is refused.
    if pat_count >= 3:
        last_tile = params.n_tiles - 1
        for label, pattern, beat, tile, cmd in (
                ("soft reset in pattern 1", 1, bench.shift_beats // 2, 1, "ser"),
                ("soft reset in pattern 2", 2, bench.shift_beats // 3,
                 last_tile, "start"),
                ("soft reset in pattern 1, late beat", 1,
                 bench.shift_beats - 3, 2 % params.n_tiles, None)):
            bench.broadcast(model.OP_INTEST)
            bench.soft_reset_run(label, pat_count, pattern, beat, tile,
                                 window_cmd=cmd)
        bench.broadcast(model.OP_INTEST)
        bench.run(pat_count, all_tiles, faults=bench.random_faults([2]),
                  label="run after the soft resets")


def test_outward(bench):
    params = bench.params
    sc = bench.sc
    pat_count = bench.case.get("pat_count", 6)
    n_faults = bench.case.get("wire_faults", 12)
    all_tiles = bench.all_tiles
    # EXTEST in every wrapper over the serial chain, read back, port check.
    bench.broadcast(model.OP_EXTEST)
    bench.readback()
    bench.mode_check(20)
    # The testbench's wire map: which cascade wire each lane and beat
    # unloads (the rest are other cells or masked).
    geometry = model.OutwardPatternSet(params, model.wbr_length(params)[1], 2,
                                       random.Random(0), 0)
    for beat in range(geometry.shift_beats):
        for seg in range(params.tam_w):
            wire = geometry.wire_at(seg, beat)
            if wire is not None:
                sc.add(C_WIREMAP, beat, seg, wire + 1,
                       note=f"beat {beat} lane {seg} unloads cascade wire {wire}")
    # Fault-free: every tile passes, run time exact.
    bench.outward_run(pat_count, all_tiles, label="outward run, fault-free",
                      figure=True)
    bench.outward_run(pat_count, all_tiles, label="outward run, fault-free, "
                      "other primary inputs")
    # One wire fault a run: stuck-at-0, stuck-at-1, swapped in turn, on
    # different pairs (the first and the wrap-around pair among them) and
    # wires.
    kinds = [model.W_SA0, model.W_SA1, model.W_SWAP]
    pairs = [0, params.n_tiles - 1] + [bench.rng.randrange(params.n_tiles)
                                       for _ in range(n_faults)]
    for index in range(n_faults):
        kind = kinds[index % 3]
        pair = pairs[index]
        top = params.casc_w - 1 if kind == model.W_SWAP else params.casc_w
        wire = (index // 3 + bench.rng.randrange(top)) % top
        wires = (3 << wire) if kind == model.W_SWAP else (1 << wire)
        bench.outward_run(pat_count, all_tiles, wire_faults={pair: {wire: kind}},
                          locate=(pair, wires),
                          label=f"outward run, pair {pair} wire {wire} "
                                f"{model.WIRE_FAULT_NAMES[kind]}")
    sc.add(C_CASCFIG, note="cascade fault figure")
    sc.add(C_PISET, 0, 0, note="primary inputs random again")
    bench.broadcast(model.OP_NORMAL)
    bench.readback()
    bench.mode_check(20)


# WSC bits as the testbench drives them on ext_wsc_i: {select_wir, shift_wr,
# capture_wr, update_wr, wrstn}.
WSC_IDLE, WSC_WRSTN_LOW = 0x01, 0x00
WSC_SELECT_WIR, WSC_SHIFT, WSC_CAPTURE, WSC_UPDATE = 0x10, 0x08, 0x04, 0x02


def ext_wir_scan(bench, opcodes, readback=True, update=True):
    """Chain-long WIR scan from the external WSC source, one WSC action a
    clock: CaptureWR (with readback), N_TILES * 4 ShiftWR clocks in parts of
    up to 32 bits with ext_wso_o checked against the model, UpdateWR after
    the last part.  The chain mapping is the serial commands' one."""
    bits_in = model.wir_bits(bench.params, opcodes)
    bits_out = model.wir_bits(bench.params, bench.opcodes)
    parts_in = model.chunks(bits_in)
    parts_out = model.chunks(bits_out)
    for index, ((din, length), (dout, _)) in enumerate(zip(parts_in,
                                                           parts_out)):
        last = index == len(parts_in) - 1
        flags = EXT_SELECT_WIR
        if readback:
            flags |= EXT_CHECK
            if index == 0:
                flags |= EXT_CAPTURE
        if update and last:
            flags |= EXT_UPDATE
        bench.sc.add(C_EXTSCAN, flags, length, din, dout,
                     note=f"external WIR scan part {index}")
    if update:
        bench.opcodes = list(opcodes)
        bench.modes = [model.opcode_mode(op) for op in opcodes]


def ext_readback(bench):
    ext_wir_scan(bench, bench.opcodes, readback=True)


def test_wsc_ext(bench):
    """The external WSC source (WSC_SEL, ext_wsc_i, ext_wsi_i, ext_wso_o)."""
    params = bench.params
    sc = bench.sc
    n_tiles = params.n_tiles
    pat_count = bench.case.get("pat_count", 3)
    all_tiles = bench.all_tiles
    sc.add(C_EXTWSOCHK, 1, note="ext_wso_o equals wso_i every clock")
    sc.rd("WSC_SEL", 0, note="WSC_SEL at reset")
    sc.rd("STATUS", 0, model.ST_WSC_EXT)
    bench.readback()
    # EXTERNAL = 0: the external port has no effect, even a WRSTN pulse.
    bench.broadcast(model.OP_ISOLATE)
    bench.readback()
    sc.add(C_SERMARK, note="count serial control clocks at the wrappers")
    ext_wir_scan(bench, [model.OP_EXTEST] * n_tiles, readback=False,
                 update=False)
    sc.add(C_EXTSCAN, EXT_SELECT_WIR | EXT_CAPTURE | EXT_UPDATE, 32,
           0xFFFFFFFF, 0, note="external capture, shift and update, "
                               "not selected")
    sc.add(C_EXTACT, WSC_WRSTN_LOW, 0, 3, note="external WRSTN, not selected")
    sc.add(C_NOSER, note="no external WSC action reached the wrappers")
    bench.readback()
    bench.mode_check(20)
    # EXTERNAL = 1: per-tile opcodes through the external port, read back.
    sc.wr("WSC_SEL", 1, note="hand the WSC to the external source")
    sc.rd("WSC_SEL", 1)
    sc.rd("STATUS", model.ST_WSC_EXT, model.ST_WSC_EXT | model.ST_SER_BUSY,
          note="STATUS.WSC_EXT follows the select")
    choices = [model.OP_NORMAL, model.OP_INTEST, model.OP_EXTEST,
               model.OP_ISOLATE, model.OP_BYPASS] + list(range(4, 15))
    for rnd in range(2):
        opcodes = [choices[(tile + 7 * rnd) % len(choices)]
                   for tile in range(n_tiles)]
        bench.rng.shuffle(opcodes)
        ext_wir_scan(bench, opcodes, readback=True)
        ext_readback(bench)
        bench.mode_check()
    # A shift without UpdateWR leaves every mode alone.
    sc.add(C_EXTSCAN, EXT_SELECT_WIR, 12, 0xABC, 0,
           note="external WIR shift without update")
    bench.mode_check(20)
    ext_readback(bench)
    # The engine's serial commands are refused while the external source is
    # selected: nothing shifts, the modes stay.
    sc.wr("ERROR", model.ERR_ALL)
    sc.add(C_SERMARK)
    for cmd, what in ((model.SER_WIR_BCAST | (model.OP_BYPASS << 16),
                       "WIR broadcast"),
                      (model.SER_SCAN | (31 << 8) | (1 << 4), "scan"),
                      (model.SER_RESET, "wrapper reset")):
        sc.wr("SER_CMD", cmd, note=f"{what} with the external WSC selected")
        sc.rd("STATUS", model.ST_WSC_EXT, model.ST_WSC_EXT | model.ST_SER_BUSY,
              note="not busy")
        sc.rd("ERROR", model.ERR_SER_REFUSED, model.ERR_ALL)
        sc.wr("ERROR", model.ERR_ALL)
    sc.add(C_WAIT, 4 * n_tiles + 8)
    sc.add(C_NOSER, note="the refused commands shifted nothing")
    bench.mode_check(20)
    ext_readback(bench)
    # External WRSTN low: every wrapper NORMAL.
    sc.add(C_EXTACT, WSC_WRSTN_LOW, 0, 1, note="external WRSTN low, 1 clock")
    bench.opcodes = [model.OP_NORMAL] * n_tiles
    bench.modes = [model.MODE_NORMAL] * n_tiles
    bench.mode_check(20)
    ext_readback(bench)
    # INTEST through the external port, then a run with the external source
    # still selected: a WSC_SEL change while the run is busy is refused and
    # the value kept; a write of the same value is no change.
    ext_wir_scan(bench, [model.OP_INTEST] * n_tiles, readback=True)
    ext_readback(bench)
    bench.mode_check(20)
    sc.wr("ERROR", model.ERR_ALL)
    bench.wsc_ext = model.ST_WSC_EXT

    def switch_mid_run(bench):
        sc.add(C_WAIT, 60)
        sc.rd("STATUS", model.ST_RUN_BUSY | model.ST_WSC_EXT,
              model.ST_RUN_BUSY | model.ST_WSC_EXT, note="busy, external")
        sc.wr("WSC_SEL", 1, note="WSC_SEL written with its value while busy")
        sc.rd("ERROR", 0, model.ERR_ALL, note="no change, no refusal")
        sc.wr("WSC_SEL", 0, note="WSC_SEL change while a run is busy")
        sc.rd("WSC_SEL", 1, note="the change was refused, the value kept")
        sc.rd("ERROR", model.ERR_WSC_SEL_REFUSED, model.ERR_ALL)
        sc.rd("STATUS", model.ST_RUN_BUSY | model.ST_WSC_EXT,
              model.ST_RUN_BUSY | model.ST_WSC_EXT)
        sc.add(C_SERMARK)
        sc.wr("SER_CMD", model.SER_WIR_BCAST | (model.OP_BYPASS << 16),
              note="WIR broadcast while busy and external")
        sc.add(C_WAIT, 4 * n_tiles + 8)
        sc.add(C_NOSER, note="nothing shifted")
    bench.run(pat_count, all_tiles,
              faults=bench.random_faults([2, n_tiles - 3]),
              during=switch_mid_run,
              expect_error=model.ERR_WSC_SEL_REFUSED | model.ERR_SER_REFUSED,
              label="run with the external WSC selected")
    sc.rd("WSC_SEL", 1, note="still external after the run")
    sc.wr("ERROR", model.ERR_ALL)
    ext_readback(bench)
    # The engine's WRSTN (soft reset) reaches the wrappers with the external
    # source selected: WRSTN is the AND of both.
    sc.wr("CTRL", model.CTRL_SOFT_RESET, note="soft reset, external selected")
    sc.add(C_WAITIDLE, 2000)
    sc.rd("WSC_SEL", 1, note="registers keep their values")
    sc.rd("ERROR", 0, model.ERR_ALL)
    bench.opcodes = [model.OP_NORMAL] * n_tiles
    bench.modes = [model.MODE_NORMAL] * n_tiles
    ext_readback(bench)
    bench.mode_check(20)
    # Back to EXTERNAL = 0: the engine's serial commands work again and the
    # external port has no effect.
    sc.wr("WSC_SEL", 0, note="the WSC back to the engine")
    sc.rd("WSC_SEL", 0)
    sc.rd("STATUS", 0, model.ST_WSC_EXT, note="STATUS.WSC_EXT cleared")
    bench.wsc_ext = 0
    opcodes = [choices[(tile + 3) % len(choices)] for tile in range(n_tiles)]
    bench.rng.shuffle(opcodes)
    bench.wir_scan(opcodes, readback=False)
    bench.readback()
    bench.mode_check()
    sc.add(C_SERMARK)
    ext_wir_scan(bench, [model.OP_ISOLATE] * n_tiles, readback=False,
                 update=False)
    sc.add(C_EXTSCAN, EXT_SELECT_WIR | EXT_UPDATE, 4, 0x3, 0,
           note="external shift and update, not selected")
    sc.add(C_EXTACT, WSC_WRSTN_LOW, 0, 3, note="external WRSTN, not selected")
    sc.add(C_NOSER, note="no external WSC action reached the wrappers")
    sc.rd("ERROR", 0, model.ERR_ALL)
    bench.readback()
    bench.mode_check(20)
    bench.broadcast(model.OP_INTEST)
    bench.readback()
    bench.run(pat_count, all_tiles, faults=bench.random_faults([1]),
              label="run after the external source")
    # A WSC_SEL change while a serial command is busy is refused.
    sc.wr("ERROR", model.ERR_ALL)
    sc.wr("SER_CMD", model.SER_WIR_BCAST | (model.OP_BYPASS << 16),
          note="a long serial command")
    sc.rd("STATUS", model.ST_SER_BUSY, model.ST_SER_BUSY | model.ST_WSC_EXT)
    sc.wr("WSC_SEL", 1, note="switch while a serial command is busy")
    sc.rd("WSC_SEL", 0, note="the switch was refused")
    sc.add(C_WAITIDLE, 2000)
    sc.rd("ERROR", model.ERR_WSC_SEL_REFUSED, model.ERR_ALL)
    sc.rd("STATUS", 0, model.ST_WSC_EXT)
    sc.wr("ERROR", model.ERR_ALL)
    bench.opcodes = [model.OP_BYPASS] * n_tiles
    bench.modes = [model.MODE_BYPASS] * n_tiles
    bench.readback()
    bench.mode_check(20)
    # A pin reset returns WSC_SEL to 0.
    sc.wr("WSC_SEL", 1)
    bench.pin_reset()
    sc.rd("WSC_SEL", 0, note="WSC_SEL after a pin reset")
    bench.readback()
    bench.mode_check(20)
    sc.add(C_EXTWSOCHK, 0)


TESTS = {"wir": test_wir, "inward": test_inward, "campaign": test_campaign,
         "runtime": test_runtime, "corner": test_corner,
         "outward": test_outward, "wsc_ext": test_wsc_ext}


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
    case = read_case(args.case)
    bench = Bench(case)
    bench.header()
    for name in str(case.get("test", "")).split(","):
        if name not in TESTS:
            sys.exit(f"unknown test '{name}' in {args.case}")
        TESTS[name](bench)
    bench.write(args.out)


if __name__ == "__main__":
    main()
