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
(C_MEMSIZE, C_SERMAP, C_SERDIFF, C_SERLOCCLR, C_SERLOC, C_CASCEXP,
 C_CASCLOCM, C_STROBETILE, C_WATCH, C_WATCHNEXT, C_WBRSET, C_EXTPUSH,
 C_EXTRUN) = range(43, 56)
C_WALKFIG, C_STALLBURST, C_WRAT, C_STALLS, C_WATCHTILE, C_BYPASS = range(56, 62)
C_HOLD, C_HOLDCHK, C_PINRESETAT = range(62, 65)
# C_EXTSCAN flags: SelectWIR, CaptureWR before, UpdateWR after, check WSO.
EXT_SELECT_WIR, EXT_CAPTURE, EXT_UPDATE, EXT_CHECK = 1, 2, 4, 8

EV_PSHIFT, EV_SSHIFT = 0, 1
# RT_BOUND: exact when record 0 came inside the bound, else counted;
# RT_INSIDE: record 0 must come inside the bound, and the run is exact.
# RT_COUNTED: the run time is exact and STALL_CYCLES is checked on its own.
RT_EXACT, RT_STALLED, RT_ANY, RT_BOUND, RT_INSIDE, RT_COUNTED = range(6)
# C_RUNTIME tag bits above the mode (they name the FIGURE lines): bit 4 asks
# for FIGURE lines, bit 5 stop on fail with no stop, bit 6 stopped, bit 7
# STALL held off until record 0, bit 8 STALL bursts, bits 10:9 a software
# abort before, at or after the stop edge (1, 2, 3), bits 31:12 the run's
# first failing slot plus one (0: none).
TAG_FIGURE, TAG_STOP_ON_FAIL, TAG_STOPPED, TAG_AFTER_FIRST = 16, 32, 64, 128
TAG_BURSTS, TAG_ABORT_SHIFT, TAG_SLOT_SHIFT = 256, 9, 12
# Array sizes of the testbench; the files are padded to them so that
# $readmemh reads them whole.
# (mem_words in a case overrides MEM_WORDS; the testbench's MEM_WORDS
# parameter must match it.)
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
        # STALL only from record 1 of a run on (record 0 unstalled).
        self.stall_after_first = 0
        # STATUS.WSC_EXT while the external WSC source is selected.
        self.wsc_ext = 0
        self.mem_words = case.get("mem_words", MEM_WORDS)
        # Output update stages of every wrapper (safe values out of reset).
        self.upd = model.safe_update_stages(self.params)
        # Parallel bypass register of every wrapper (0 out of reset; None
        # once a run strobed it where this model does not follow it, or
        # after WRSTN, whose effect on it the specification does not name).
        self.bypass = [0] * self.params.n_tiles

    # ---------------------------------------------------------------- setup
    def header(self):
        params = self.params
        self.sc.add(C_CONFIG, params.n_tiles, params.tam_w, params.chain_len,
                    params.tam_latency | (params.in_w << 8) | (params.out_w << 16)
                    | (params.casc_w << 24), note="parameters the script assumes")
        self.sc.add(C_MEMSIZE, self.mem_words, note="pattern memory words")
        self.sc.add(C_TAMSPLIT, self.case.get("tam_fwd", 0),
                    note="TAM latency flops on the forward path")
        for seg, length in enumerate(self.chains):
            self.sc.add(C_CHAIN, seg, length, note=f"core chain {seg}")
        self.memcfg(1, 1, 0)

    def memcfg(self, lat_min, lat_max, stall, after_first=False):
        """Pattern slave latency and STALL; with after_first, STALL is held
        off until record 0 of each run is accepted."""
        self.lat = (lat_min, lat_max, stall)
        self.stall_after_first = 1 if after_first else 0
        self.sc.add(C_MEMCFG, lat_min, lat_max, stall, self.stall_after_first,
                    note=f"pattern slave latency {lat_min}..{lat_max}, "
                         f"stall {stall}%"
                         + (" after record 0" if after_first else ""))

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

    def wrappers_reset(self):
        """rst_n or WRSTN: every wrapper NORMAL, update stages safe."""
        self.opcodes = [model.OP_NORMAL] * self.params.n_tiles
        self.modes = [model.MODE_NORMAL] * self.params.n_tiles
        self.upd = model.safe_update_stages(self.params)
        self.bypass = [None] * self.params.n_tiles

    def mode_check(self, cycles=40):
        for tile, mode in enumerate(self.modes):
            self.sc.add(C_MODESET, tile, mode)
        self.sc.add(C_MODECHK, cycles, note="port-level mode check")

    # ---------------------------------------------------------------- runs
    def program(self, base_word, pat_count, mask, shift_beats=None,
                timeout=0, outward=False, stop=False, fail_skip=None):
        self.sc.wr("PAT_BASE", base_word * 4)
        self.sc.wr("PAT_COUNT", pat_count)
        self.sc.wr("SHIFT_BEATS", self.shift_beats if shift_beats is None
                   else shift_beats)
        self.sc.wr("RUN_MODE", (1 if outward else 0) | (2 if stop else 0))
        if fail_skip is not None:
            self.sc.wr("FAIL_SKIP", fail_skip)
        self.sc.wr("TILE_MASK0", mask & 0xFFFFFFFF)
        self.sc.wr("TILE_MASK1", mask >> 32)
        self.sc.wr("FETCH_TIMEOUT", timeout)
        self.sc.wr("ERROR", model.ERR_ALL, note="clear the error bits")
        self.sc.wr("IRQ_STATUS", 1, note="clear IRQ_STATUS.DONE")
        self.sc.wr("IRQ_EN", 1, note="interrupt on DONE")

    def make_patterns(self, pat_count, directed=False, mask_drop=0.0,
                      mask_ones=False, accept=None, keep=None):
        """A pattern set in memory; with accept, drawn again until
        accept(pats) holds; with keep, compared only where keep(pattern,
        beat) holds."""
        for _ in range(100):
            pats = model.PatternSet(self.params, self.chains, self.shift_beats,
                                    pat_count, self.rng, directed=directed,
                                    mask_drop=mask_drop, mask_ones=mask_ones)
            if keep is not None:
                pats.restrict(keep)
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

    def check_maps(self, fail, abort, done, active, stop=None):
        self.sc.add(C_FAILMAP, fail & 0xFFFFFFFF, fail >> 32,
                    note="FAIL_MAP against the model")
        maps = (("ABORT", abort), ("DONE", done), ("ACTIVE", active))
        if stop is not None:
            maps += (("STOP", stop),)
        for name, value in maps:
            self.sc.rd(f"{name}_MAP0", value & 0xFFFFFFFF)
            self.sc.rd(f"{name}_MAP1", value >> 32)
        self.maps = {"FAIL": fail, "ABORT": abort, "DONE": done,
                     "ACTIVE": active}

    def check_contexts(self, contexts, campaign_tiles=(), ctx2=False):
        for tile in range(self.params.n_tiles):
            ctx = contexts.get(tile, model.Context())
            flags = 1 if tile in campaign_tiles else 0
            # Bit 1: check DIAG_CTX2 too, bit 8 its first_valid.
            if ctx2:
                flags |= 2 | (ctx.ctx2() << 8)
            self.sc.add(C_DIAGCHK, tile, ctx.ctx0(), ctx.ctx1(), flags,
                        note=f"context of tile {tile}")

    def run(self, pat_count, mask, faults=None, timing=RT_EXACT,
            directed=False, mask_drop=0.0, campaign=False, during=None,
            expect_error=0, label="run", figure=False, patterns=None,
            stop=False, fail_skip=None, skip_written=True, bursts=None,
            abort_at=None, stalls=None):
        """A complete inward run, checked against the model.  With stop,
        RUN_MODE.STOP_ON_FAIL is set; with fail_skip, FAIL_SKIP is written;
        either also checks STATUS.STOPPED, STOP_MAP and DIAG_CTX2; with
        skip_written False the run expects fail_skip without writing it (the
        value a write during the previous run left).  bursts [(edge, clocks)]
        holds the pattern slave's STALL high in the clocks ending at edges
        E0 + edge .. E0 + edge + clocks - 1.  With stop and abort_at = d, a
        software abort is taken at edge S + d, S the stop edge (its write
        accepted one edge earlier): d <= 0 aborts the run there, d > 0 comes
        after the stop and is ignored.  With stalls, STALL_CYCLES must read
        exactly that.  Returns the expected contexts (and sets
        self.last_stop to the stop's slot index, or None)."""
        params = self.params
        faults = faults or {}
        newer = stop or fail_skip is not None
        skip = fail_skip or 0
        if patterns is None:
            patterns = self.make_patterns(pat_count, directed, mask_drop)
        pats, base = patterns
        self.sc.add(C_PRINT, len(self.sc.cmds), note=label)
        self.program(base, pat_count, mask, stop=stop,
                     fail_skip=fail_skip if skip_written else None)
        self.inject(faults)
        for edge, clocks in bursts or ():
            self.sc.add(C_STALLBURST, edge, clocks,
                        note=f"slave STALL in the clocks ending at edges "
                             f"E0 + {edge} to E0 + {edge + clocks - 1}")
        beats = self.shift_beats + 1
        compares = {tile: pats.compares(faults.get(tile, []))
                    for tile in range(params.n_tiles) if (mask >> tile) & 1}
        for tile in range(params.n_tiles):
            if (mask >> tile) & 1 and self.modes[tile] == model.MODE_BYPASS:
                self.bypass[tile] = None
        total = params.n_tiles * pat_count * beats
        first, issued = (model.stop_point(params, pat_count, beats, compares,
                                          mask) if stop else (None, total))
        first_fail = (model.first_fail_slot(params, beats, compares, mask)
                      if stop else None)
        self.last_stop = first
        aborted = False
        if first is None:
            expected = params.run_time(pat_count, self.shift_beats)
        else:
            expected = params.n_tiles + first + 2 * params.tam_latency + 5
        self.start()
        if abort_at is not None:
            if first is None:
                sys.exit(f"{label}: an abort at the stop edge needs a stop")
            # The stop edge S = I0 + k + 2 + TAM_LATENCY; an ABORT write
            # accepted at edge A raises the abort request in the clock ending
            # at A + 1.
            stop_edge = model.slot_edge(params, first) + 2 + params.tam_latency
            self.sc.add(C_WRAT, R["CTRL"], model.CTRL_ABORT,
                        stop_edge + abort_at - 1,
                        note=f"ABORT taken at the stop edge {abort_at:+d}")
            if abort_at <= 0:
                # Taken like any abort at Ax = S + d: the slots issued before
                # Ax drain, the run ends at Ax + TAM_LATENCY + 2.
                aborted = True
                issued += abort_at
                expected += abort_at
        if during:
            during(self)
        self.sc.add(C_WAITIRQ, 4 * params.run_time(pat_count, self.shift_beats)
                    + 4000, note="wait for DONE")
        stopped = first is not None and not aborted
        if timing is not None:
            tags = TAG_FIGURE if figure else 0
            tags |= TAG_STOP_ON_FAIL if stop and not stopped else 0
            tags |= TAG_STOPPED if stopped else 0
            tags |= TAG_AFTER_FIRST if self.stall_after_first else 0
            tags |= TAG_BURSTS if bursts else 0
            if abort_at is not None:
                tags |= (2 + max(-1, min(1, abort_at))) << TAG_ABORT_SHIFT
            if first_fail is not None:
                tags |= (first_fail + 1) << TAG_SLOT_SHIFT
            self.sc.add(C_RUNTIME, expected, timing | tags,
                        self.lat[1], self.lat[2], note=f"run time {expected}")
        if stalls is not None:
            self.sc.add(C_STALLS, stalls, note=f"STALL_CYCLES {stalls}")
        contexts = {}
        fail = 0
        for tile, rows in compares.items():
            ctx = model.context_of(
                rows, skip, issued,
                lambda pat, beat, tile=tile: (params.n_tiles
                                              * (beats * pat + beat) + tile))
            contexts[tile] = ctx
            if ctx.fail:
                fail |= 1 << tile
            self.expected_txt.append(
                f"{label} tile {tile}: ctx0={ctx.ctx0():08x} "
                f"ctx1={ctx.ctx1():08x} ctx2={ctx.ctx2():x} "
                f"faults={faults.get(tile, [])}")
        if first is not None:
            self.expected_txt.append(
                f"{label}: stop at slot {first} (pattern "
                f"{first // (params.n_tiles * beats)}, beat "
                f"{first // params.n_tiles % beats}, tile "
                f"{first % params.n_tiles}), {issued} of {total} slots issued"
                + (", aborted" if aborted else ""))
        for tile, flist in faults.items():
            for fault in flist:
                self.faults_txt.append(
                    f"{label} tile {tile} active={(mask >> tile) & 1} "
                    f"{model.FAULT_NAMES[fault[0]]} index={fault[1]} "
                    f"stuck-at-{fault[2]} detected="
                    f"{contexts.get(tile, model.Context()).fail}")
        status = (model.ST_RUN_END | (model.ST_ANY_FAIL if fail else 0)
                  | self.wsc_ext | (model.ST_STOPPED if stopped else 0))
        if aborted:
            status |= (model.ST_ABORTED
                       | (model.CAUSE_SOFTWARE << model.ST_CAUSE_SHIFT))
        self.sc.rd("STATUS", status, 0x1FF if newer else 0xFF,
                   note="STATUS after the run")
        self.status = status
        self.sc.rd("ERROR", expect_error, model.ERR_ALL)
        self.sc.rd("IRQ_STATUS", 1, 1)
        ended_early = first is not None
        self.check_maps(fail, mask if aborted else 0,
                        0 if ended_early else mask, mask,
                        stop=(mask if stopped else 0) if newer else None)
        if ended_early:
            for tile in range(params.n_tiles):
                counts = (model.strobe_counts(params, beats, self.shift_beats,
                                              issued, tile)
                          if (mask >> tile) & 1 else [0, 0, 0])
                self.sc.add(C_STROBETILE, tile, *counts,
                            note=f"tile {tile} strobes up to the "
                                 + ("abort" if aborted else "stop"))
        else:
            self.sc.add(C_STROBECHK, pat_count, self.shift_beats,
                        mask & 0xFFFFFFFF, mask >> 32,
                        note="strobes per tile")
        self.check_contexts(contexts,
                            campaign_tiles=faults.keys() if campaign else (),
                            ctx2=newer)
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
                    figure=False, locate=None, pi_value=None,
                    locate_multi=None, stop=False):
        """A complete outward run over the cascade ring, checked against the
        model; wire_faults is {pair: {wire: kind}}.  With locate = (pair,
        wires), the testbench maps the reported first failure back to a tile
        pair and wires and counts the fault located when they match.  With
        locate_multi = (tiles, {pair: wires}), it does so for every failing
        tile of the mask `tiles`, one count per injected pair.  Tiles outside
        `mask` keep their update stages (self.upd) on their outputs.  With
        stop, RUN_MODE.STOP_ON_FAIL is set and the run must stop."""
        params = self.params
        n_tiles = params.n_tiles
        sc = self.sc
        wire_faults = wire_faults or {}
        if pi_value is None:
            pi_value = self.rng.getrandbits(params.n_in - params.casc_w)
        pats, base = self.outward_patterns(pat_count, pi_value)
        shift_beats = pats.shift_beats
        beats = shift_beats + 2
        sc.add(C_PRINT, len(sc.cmds), note=label)
        self.program(base, pat_count, mask, shift_beats=shift_beats,
                     outward=True, stop=stop)
        self.inject({})
        sc.add(C_PISET, pi_value, 1,
               note=f"primary inputs of every tile 0x{pi_value:x}, held")
        for pair, wires in sorted(wire_faults.items()):
            for wire, kind in sorted(wires.items()):
                sc.add(C_CASC, pair, wire, kind,
                       note=f"pair {pair}->{(pair + 1) % n_tiles} wire "
                            f"{wire} {model.WIRE_FAULT_NAMES[kind]}")
        self.start(note=f"START ({label})")
        compares, upd_full = pats.compares(wire_faults, mask, upd0=self.upd)
        total = n_tiles * pat_count * beats
        first, issued = (model.stop_point(params, pat_count, beats, compares,
                                          mask) if stop else (None, total))
        if stop and first is None:
            sys.exit(f"{label}: the outward run does not stop")
        expected = (params.run_time(pat_count, shift_beats, outward=True)
                    if first is None else
                    n_tiles + first + 2 * params.tam_latency + 5)
        sc.add(C_WAITIRQ, 4 * params.run_time(pat_count, shift_beats,
                                              outward=True) + 4000,
               note="wait for DONE")
        tags = TAG_FIGURE if figure else 0
        if first is not None:
            tags |= TAG_STOPPED | ((first + 1) << TAG_SLOT_SHIFT)
        sc.add(C_RUNTIME, expected, RT_EXACT | tags,
               self.lat[1], self.lat[2], note=f"outward run time {expected}")
        contexts = {
            tile: model.context_of(
                rows, 0, issued,
                lambda pat, beat, tile=tile: n_tiles * (beats * pat + beat)
                + tile)
            for tile, rows in compares.items()}
        # An active tile's update stages take pattern p's load at its update
        # slot of pattern p; a stopped run leaves those of the last one that
        # issued.
        upd = [list(values) for values in self.upd]
        for tile in range(n_tiles):
            if not (mask >> tile) & 1:
                continue
            for pat in range(pat_count):
                if n_tiles * (beats * pat + shift_beats) + tile < issued:
                    upd[tile] = list(pats.drives[pat])
        if first is None and upd != upd_full:
            sys.exit("model: the update stages after the run disagree")
        self.upd = upd
        fail = 0
        for tile, ctx in contexts.items():
            if ctx.fail:
                fail |= 1 << tile
            self.expected_txt.append(
                f"{label} tile {tile}: ctx0={ctx.ctx0():08x} "
                f"ctx1={ctx.ctx1():08x}")
        if first is not None:
            self.expected_txt.append(
                f"{label}: stop at slot {first} (pattern "
                f"{first // (n_tiles * beats)}, beat "
                f"{first // n_tiles % beats}, tile {first % n_tiles}), "
                f"{issued} of {total} slots issued")
        for pair, wires in sorted(wire_faults.items()):
            receiver = (pair + 1) % n_tiles
            for wire, kind in sorted(wires.items()):
                self.faults_txt.append(
                    f"{label} pair {pair}->{receiver} wire {wire} "
                    f"{model.WIRE_FAULT_NAMES[kind]} detected="
                    f"{contexts.get(receiver, model.Context()).fail}")
        status = (model.ST_RUN_END | (model.ST_ANY_FAIL if fail else 0)
                  | (model.ST_STOPPED if first is not None else 0))
        sc.rd("STATUS", status, 0x1FF if stop else 0xFF,
              note="STATUS after the outward run")
        self.status = status
        sc.rd("ERROR", 0, model.ERR_ALL)
        sc.rd("IRQ_STATUS", 1, 1)
        if first is None:
            self.check_maps(fail, 0, mask, mask)
            sc.add(C_STROBEOUT, pat_count, shift_beats, mask & 0xFFFFFFFF,
                   mask >> 32, note="outward strobes per tile")
        else:
            self.check_maps(fail, 0, 0, mask, stop=mask)
            for tile in range(n_tiles):
                counts = (model.strobe_counts(params, beats, shift_beats,
                                              issued, tile)
                          if (mask >> tile) & 1 else [0, 0, 0])
                sc.add(C_STROBETILE, tile, *counts,
                       note=f"tile {tile} strobes up to the stop")
        # After its last update beat every active tile drives that
        # pattern's load on its outputs (the ring's fault is after them); an
        # inactive tile still drives what its update stages held before.
        for tile in range(n_tiles):
            held = sum(bit << k for k, bit in enumerate(upd[tile]))
            if (mask >> tile) & 1:
                sc.add(C_OUTCHK, tile, held, (1 << params.n_out) - 1,
                       note=f"tile {tile} outputs from its update stages")
            elif locate_multi is not None:
                sc.add(C_OUTCHK, tile, held, (1 << params.n_out) - 1,
                       note=f"inactive tile {tile} holds its update stages")
        self.check_contexts(contexts, ctx2=stop)
        if locate is not None:
            pair, wires = locate
            sc.add(C_CASCLOC, pair, wires, note=f"locate the fault of pair {pair}")
        if locate_multi is not None:
            tiles, expect = locate_multi
            for pair, wires in sorted(expect.items()):
                sc.add(C_CASCEXP, pair, wires,
                       note=f"pair {pair} has a fault on wires 0x{wires:x}")
            sc.add(C_CASCLOCM, tiles & 0xFFFFFFFF, tiles >> 32,
                   note="locate every fault from the failing tiles")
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
        self.wrappers_reset()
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
        self.wrappers_reset()
        self.bypass = [0] * self.params.n_tiles
        self.status = 0
        self.maps = {"FAIL": 0, "ABORT": 0, "DONE": 0, "ACTIVE": 0}
        self.sc.rd("STATUS", 0, note="STATUS at reset")
        self.sc.rd("ERROR", 0)
        self.sc.rd("PAT_COUNT", 0)
        self.sc.rd("TILE_MASK0", 0)

    def drain_run(self, pat_count, mask, faults, patterns, label, hold=None,
                  ctrl_at=None, pin_reset_at=None, err_at=None):
        """An inward run with RUN_MODE.STOP_ON_FAIL and FAIL_SKIP 0 that
        must stop, checked against the model around its stop edge S, with
        at most one of: hold = (record, clocks), the pattern slave holds
        that record back so that the first slot of its beat issues `clocks`
        late (None: not during the run); ctrl_at = (CTRL value, d), an
        ABORT or SOFT_RESET write whose abort is taken at S + d; pin_reset_at
        = d, rst_n asserted in the clock ending at S + d, in the drain
        (1 <= d <= TAM_LATENCY + 2); err_at = (record, d), that record,
        needed only after S, answers ERR and the engine samples it at S + d.
        An abort taken at or before S wins over the stop; a later one and an
        ERR sampled after S are ignored (spec: Timing, Stop on fail).
        Returns the expected contexts, or None after a pin reset."""
        params = self.params
        sc = self.sc
        n_tiles = params.n_tiles
        latency = params.tam_latency
        pats, base = patterns
        beats = self.shift_beats + 1
        total = n_tiles * pat_count * beats
        compares = {tile: pats.compares(faults.get(tile, []))
                    for tile in range(n_tiles) if (mask >> tile) & 1}
        hold_slot = hold_clocks = None
        if hold is not None:
            hold_record, hold_clocks = hold
            hold_slot = model.first_slot_of_record(params, hold_record,
                                                   self.shift_beats)
        edges = model.issue_edges(params, total, hold_slot, hold_clocks)
        first = model.first_fail_slot(params, beats, compares, mask)
        stop_edge = model.stop_edge(params, edges, first)
        if stop_edge is None:
            sys.exit(f"{label}: the run does not stop")
        abort_edge, cause, err_edge = None, model.CAUSE_NONE, None
        if ctrl_at is not None:
            abort_edge = stop_edge + ctrl_at[1]
            cause = model.CAUSE_SOFTWARE
        if err_at is not None:
            err_record, delta = err_at
            if model.first_slot_of_record(params, err_record, self.shift_beats) \
                    < first + latency + 3:
                sys.exit(f"{label}: the ERR's record is needed before S + 1")
            # ERR sampled at edge Z raises fetch_err in the clock ending at
            # Z + 1, where the abort is taken.
            err_edge = stop_edge + delta
            abort_edge = err_edge + 1
            cause = model.CAUSE_FETCH
        aborted = abort_edge is not None and abort_edge <= stop_edge
        cut = abort_edge if aborted else stop_edge
        issued, lost = model.cut_slots(params, edges, cut)
        end_edge = cut + latency + 2
        error = (model.ERR_FETCH
                 if err_edge is not None and err_edge <= cut else 0)
        self.last_stop = first
        sc.add(C_PRINT, len(sc.cmds), note=label)
        self.program(base, pat_count, mask, stop=True, fail_skip=0)
        self.inject(faults)
        if hold is not None:
            # Released at edge X, the record's ACK is sampled at X + 1 and
            # its slot issues at X + 2 (spec: Timing, record 0's example).
            release = (0 if hold_clocks is None else
                       model.slot_edge(params, hold_slot) + hold_clocks - 2)
            sc.add(C_HOLD, 4 * (base + hold_record), release, 0,
                   note=f"record {hold_record} held "
                        + ("for good" if hold_clocks is None
                           else f"{hold_clocks} clocks"))
        if err_at is not None:
            sc.add(C_HOLD, 4 * (base + err_record), err_edge - 1, 1,
                   note=f"ERR on record {err_record}, sampled at S {delta:+d}")
        sc.add(C_WRSTNMARK, note="count WRSTN clocks from here")
        self.start(note=f"START ({label})")
        soft = ctrl_at is not None and ctrl_at[0] == model.CTRL_SOFT_RESET
        if ctrl_at is not None:
            sc.add(C_WRAT, R["CTRL"], ctrl_at[0], abort_edge - 1,
                   note=("SOFT_RESET" if soft else "ABORT")
                        + f" taken at the stop edge {ctrl_at[1]:+d}")
        if pin_reset_at is not None:
            if not 1 <= pin_reset_at <= latency + 2:
                sys.exit(f"{label}: a pin reset outside the drain")
            sc.add(C_PINRESETAT, stop_edge + pin_reset_at, 2,
                   note=f"pin reset in the clock ending at S + {pin_reset_at}")
            self.expected_txt.append(
                f"{label}: stop at slot {first}, S = E0 + {stop_edge}, pin "
                f"reset in the clock ending at S + {pin_reset_at}, "
                f"{issued} slots issued")
            for tile in range(n_tiles):
                counts = (model.strobe_counts(params, beats, self.shift_beats,
                                              issued, tile)
                          if (mask >> tile) & 1 else [0, 0, 0])
                sc.add(C_STROBETILE, tile, *counts,
                       note=f"tile {tile} strobes up to the pin reset")
            self.wrappers_reset()
            self.bypass = [0] * n_tiles
            self.status = 0
            self.maps = {"FAIL": 0, "ABORT": 0, "DONE": 0, "ACTIVE": 0}
            self.reset_values()
            self.readback()
            self.mode_check(40)
            return None
        sc.add(C_WAITIRQ, 4 * params.run_time(pat_count, self.shift_beats)
               + 4000, note="wait for DONE")
        tags = (TAG_STOPPED if not aborted else 0) | ((first + 1) << TAG_SLOT_SHIFT)
        sc.add(C_RUNTIME, end_edge, RT_COUNTED | tags, self.lat[1], self.lat[2],
               note=f"run time {end_edge}")
        sc.add(C_STALLS, lost, note=f"STALL_CYCLES {lost}")
        if hold is not None:
            sc.add(C_HOLDCHK, 0 if hold_clocks is None else release + 1, 0,
                   note="the held record answered where the stall ends")
        if err_at is not None:
            sc.add(C_HOLDCHK, err_edge, 1, note="ERR sampled where intended")
        contexts = {}
        fail = 0
        for tile, rows in compares.items():
            ctx = model.context_of(
                rows, 0, issued,
                lambda pat, beat, tile=tile: (n_tiles * (beats * pat + beat)
                                              + tile))
            contexts[tile] = ctx
            if ctx.fail:
                fail |= 1 << tile
            self.expected_txt.append(
                f"{label} tile {tile}: ctx0={ctx.ctx0():08x} "
                f"ctx1={ctx.ctx1():08x} ctx2={ctx.ctx2():x} "
                f"faults={faults.get(tile, [])}")
        self.expected_txt.append(
            f"{label}: first failing slot {first}, S = E0 + {stop_edge}, "
            + (f"aborted at E0 + {cut}" if aborted else "stopped")
            + f", {issued} slots issued, {lost} lost, end E0 + {end_edge}")
        status = (model.ST_RUN_END | (model.ST_ANY_FAIL if fail else 0)
                  | self.wsc_ext
                  | (model.ST_ABORTED | (cause << model.ST_CAUSE_SHIFT)
                     if aborted else model.ST_STOPPED))
        sc.rd("STATUS", status, 0x1FF, note="STATUS after the run")
        self.status = status & 0xFF
        sc.rd("ERROR", error, model.ERR_ALL)
        sc.rd("FAIL_ADDR", 4 * (base + err_record) if error else 0)
        sc.rd("IRQ_STATUS", 1 | (2 if error else 0), 3)
        self.check_maps(fail, mask if aborted else 0, 0, mask,
                        stop=0 if aborted else mask)
        for tile in range(n_tiles):
            counts = (model.strobe_counts(params, beats, self.shift_beats,
                                          issued, tile)
                      if (mask >> tile) & 1 else [0, 0, 0])
            sc.add(C_STROBETILE, tile, *counts,
                   note=f"tile {tile} strobes up to the "
                        + ("abort" if aborted else "stop"))
        self.check_contexts(contexts, ctx2=True)
        if soft:
            # WRSTN follows the run's end edge; registers keep their values
            # (a stopped run's when the abort came after S).
            sc.add(C_WAITIDLE, 2000, note="the soft reset's WRSTN pulse ends")
            sc.add(C_WRSTNCHK, model.WRSTN_CLOCKS, 3,
                   note="WRSTN after the end edge, one pulse")
            sc.rd("STATUS", status, 0x1FF, note="the soft reset keeps STATUS")
            sc.rd("PAT_COUNT", pat_count, note="registers keep their values")
            self.wrappers_reset()
            self.readback()
            self.mode_check(40)
        return contexts

    def reset_values(self):
        """Every register of the map at its reset value (spec: Registers)."""
        params = self.params
        sc = self.sc
        sc.rd("ID", model.ID_VALUE)
        sc.rd("CONFIG", params.n_tiles | (params.tam_w << 8)
              | (params.tam_latency << 12) | (params.chain_len << 16))
        sc.rd("SHIFT_BEATS", model.ceil_div(params.chain_len, params.tam_w),
              note="SHIFT_BEATS at ceil(CHAIN_LEN / TAM_W)")
        for name in ("STATUS", "ERROR", "IRQ_EN", "IRQ_STATUS", "PAT_BASE",
                     "PAT_COUNT", "RUN_MODE", "TILE_MASK0", "TILE_MASK1",
                     "FETCH_TIMEOUT", "FAIL_SKIP", "FAIL_MAP0", "FAIL_MAP1",
                     "ABORT_MAP0", "ABORT_MAP1", "DONE_MAP0", "DONE_MAP1",
                     "ACTIVE_MAP0", "ACTIVE_MAP1", "STOP_MAP0", "STOP_MAP1",
                     "RUN_CYCLES", "STALL_CYCLES", "FAIL_ADDR", "DIAG_INDEX",
                     "DIAG_CTX0", "DIAG_CTX1", "DIAG_CTX2", "SER_CMD",
                     "SER_DIN", "SER_DOUT", "WSC_SEL"):
            sc.rd(name, 0, note=f"{name} at reset")

    def random_faults(self, tiles):
        tile_model = model.Tile(self.params, self.chains)
        return {tile: [model.random_fault(self.params, tile_model.m_cells, self.rng)]
                for tile in tiles}

    def write(self, out_dir):
        os.makedirs(out_dir, exist_ok=True)
        self.sc.write(out_dir)
        top = self.mem_words
        if self.mem and max(self.mem) >= top:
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
    bench.wrappers_reset()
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


def burst_edge(bench, pattern, beat, phase):
    """Edge, from E0, that ends the first clock of a STALL burst starting
    `phase` clocks after the clock in which an inward run without stalls
    pops the record of shift beat `beat` of `pattern` (its first slot's
    issue edge, spec: Timing)."""
    params = bench.params
    slot = params.n_tiles * ((bench.shift_beats + 1) * pattern + beat)
    return model.slot_edge(params, slot) + 1 + phase


def prefetch_bursts(bench, pat_count, bursts, beyond):
    """STALL bursts after record 0 at the latency bound N_TILES - 2, each
    (pattern, beat, phase, clocks).  A record is needed every N_TILES clocks,
    so D records of prefetch hold about D * N_TILES clocks: a burst of B
    clocks followed by the read latency is covered by four records when
    B + N_TILES <= 4 * N_TILES (spec: Timing), with no lost slot and the
    exact run time.  `beyond` is one burst longer than four records hold:
    stalls counted, run time = formula + STALL_CYCLES, no false fail."""
    params = bench.params
    bound = params.n_tiles - 2
    bench.memcfg(bound, bound, 0)
    for index, (pattern, beat, phase, clocks) in enumerate(bursts):
        if clocks + params.n_tiles > 4 * params.n_tiles:
            sys.exit("a burst inside the prefetch is longer than it holds")
        if pattern + 1 >= pat_count:
            sys.exit("a burst needs records left to fetch behind it")
    tiles = bench.rng.sample(range(params.n_tiles), 2)
    bench.run(pat_count, bench.all_tiles, faults=bench.random_faults(tiles),
              bursts=[(burst_edge(bench, pattern, beat, phase), clocks)
                      for pattern, beat, phase, clocks in bursts],
              figure=True, label=f"latency {bound} with STALL bursts the "
                                 f"prefetch covers")
    if beyond is not None:
        pattern, beat, phase, clocks = beyond
        if clocks + params.n_tiles <= 4 * params.n_tiles + 2:
            sys.exit("the burst beyond the prefetch is not")
        tiles = bench.rng.sample(range(params.n_tiles), 2)
        bench.run(pat_count, bench.all_tiles,
                  faults=bench.random_faults(tiles), timing=RT_STALLED,
                  bursts=[(burst_edge(bench, pattern, beat, phase), clocks)],
                  figure=True, label=f"latency {bound} with a STALL burst "
                                     f"beyond the prefetch")
    bench.memcfg(1, 1, 0)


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
    bench.wrappers_reset()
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

    # STALL bursts of 2 * N_TILES clocks at every phase of a beat, then one
    # of 5 * N_TILES.
    burst = 2 * params.n_tiles
    prefetch_bursts(bench, pat_count,
                    [(1, 2 + 6 * phase, phase, burst)
                     for phase in range(params.n_tiles)],
                    (1, 2, 0, 5 * params.n_tiles))
    bench.memcfg(lat, lat, 0)


def outward_setup(bench):
    """EXTEST in every wrapper over the serial chain, read back, port check,
    and the testbench's wire map: which cascade wire each lane and beat
    unloads (the rest are other cells or masked)."""
    params = bench.params
    sc = bench.sc
    bench.broadcast(model.OP_EXTEST)
    bench.readback()
    bench.mode_check(20)
    geometry = model.OutwardPatternSet(params, model.wbr_length(params)[1], 2,
                                       random.Random(0), 0)
    for beat in range(geometry.shift_beats):
        for seg in range(params.tam_w):
            wire = geometry.wire_at(seg, beat)
            if wire is not None:
                sc.add(C_WIREMAP, beat, seg, wire + 1,
                       note=f"beat {beat} lane {seg} unloads cascade wire {wire}")


def pick_wire(bench, kind):
    """A random wire for a fault of `kind` and the wires it touches."""
    top = bench.params.casc_w - 1 if kind == model.W_SWAP else bench.params.casc_w
    wire = bench.rng.randrange(top)
    return wire, (3 << wire) if kind == model.W_SWAP else (1 << wire)


def test_outward_multi(bench):
    """Outward runs with two cascade wire faults at once on different tile
    pairs, then with inactive tiles in the mask."""
    params = bench.params
    sc = bench.sc
    n_tiles = params.n_tiles
    pat_count = bench.case.get("pat_count", 6)
    runs = bench.case.get("multi_runs", 4)
    all_tiles = bench.all_tiles
    kinds = [model.W_SA0, model.W_SA1, model.W_SWAP]
    outward_setup(bench)
    bench.outward_run(pat_count, all_tiles, label="outward run, fault-free")
    # Two faults a run, every tile active: neighbouring pairs (0->1 and
    # 1->2), the wrap-around pair with another, then random pairs.
    pair_sets = [(0, 1), (n_tiles - 1, n_tiles // 2)]
    while len(pair_sets) < runs:
        pair_sets.append(tuple(bench.rng.sample(range(n_tiles), 2)))
    for index, pairs in enumerate(pair_sets):
        faults, expect, names = {}, {}, []
        for offset, pair in enumerate(pairs):
            kind = kinds[(index + offset) % 3]
            wire, wires = pick_wire(bench, kind)
            faults[pair] = {wire: kind}
            expect[pair] = wires
            names.append(f"pair {pair} wire {wire} "
                         f"{model.WIRE_FAULT_NAMES[kind]}")
        bench.outward_run(pat_count, all_tiles, wire_faults=faults,
                          locate_multi=(all_tiles, expect),
                          label="outward run, two faults: " + ", ".join(names))
    # Inactive tiles: no strobe, their outputs keep the update stages of the
    # last run, which the next tile captures; a tile whose upstream tile is
    # active is checked for location, every tile against the model.
    inactive = sorted({2, 3, n_tiles - 1}) if n_tiles >= 8 else [1]
    mask = all_tiles
    for tile in inactive:
        mask &= ~(1 << tile)
    clean = 0
    for tile in range(n_tiles):
        if (mask >> tile) & 1 and (mask >> ((tile - 1) % n_tiles)) & 1:
            clean |= 1 << tile
    bench.outward_run(pat_count, mask, locate_multi=(clean, {}),
                      label=f"outward run, tiles {inactive} inactive")
    # Two locatable faults between active tiles, one into an inactive tile
    # (nothing may show) and one out of an inactive tile.
    drivers = [tile for tile in range(n_tiles) if (clean >> ((tile + 1) % n_tiles)) & 1]
    pairs = bench.rng.sample(drivers, 2)
    faults, expect = {}, {}
    for offset, pair in enumerate(pairs):
        kind = kinds[offset % 3]
        wire, wires = pick_wire(bench, kind)
        faults[pair] = {wire: kind}
        expect[pair] = wires
    into = (inactive[0] - 1) % n_tiles
    if into not in faults:
        faults[into] = {0: model.W_SA1}
    out_of = inactive[-1]
    if out_of not in faults and out_of != into:
        faults[out_of] = {1: model.W_SA0}
    bench.outward_run(pat_count, mask, wire_faults=faults,
                      locate_multi=(clean, expect),
                      label=f"outward run, tiles {inactive} inactive, faults "
                            f"{sorted(faults.items())}")
    bench.outward_run(pat_count, all_tiles,
                      label="outward run, fault-free, every tile again")
    sc.add(C_CASCFIG, 0, note="cascade fault figure")
    sc.add(C_PISET, 0, 0, note="primary inputs random again")
    bench.broadcast(model.OP_NORMAL)
    bench.readback()
    bench.mode_check(20)


def serial_loads(bench, rounds):
    """Output-cell loads of every tile for `rounds` chain-long scans: the
    first two drive alternating cascade bits and their complement (every
    wire both values, every neighbour pair different, odd tiles inverted),
    the rest random."""
    params = bench.params
    casc = (1 << params.casc_w) - 1
    alternate = sum(1 << wire for wire in range(0, params.casc_w, 2))
    loads = []
    for rnd in range(rounds):
        row = []
        for tile in range(params.n_tiles):
            value = bench.rng.getrandbits(params.n_out)
            if rnd < 2:
                pattern = alternate ^ (casc if tile % 2 else 0)
                pattern ^= casc if rnd == 1 else 0
                value = (value & ~casc) | pattern
            row.append(value)
        loads.append(row)
    return loads


def serial_extest(bench, loads, pi_value, wire_faults=None, locate=None,
                  label="serial EXTEST"):
    """Chain-long DR scans of every wrapper's WBR over the daisy chain with
    the serial controller's raw scans, CaptureWR before the first part and
    UpdateWR after the last: each scan unloads what the input cells captured
    from the cascade wires and the primary inputs, and loads the output
    cells with the next round's values.  SER_DOUT is checked against the
    model on every known bit; with locate = (pair, wires) the testbench also
    compares it with the fault-free ring and names the tile pair."""
    params = bench.params
    sc = bench.sc
    wire_faults = wire_faults or {}
    pis = [pi_value] * params.n_tiles
    chain = model.SerialWbrChain(params, upd=bench.upd)
    ref = model.SerialWbrChain(params, upd=bench.upd)
    sc.add(C_PRINT, len(sc.cmds), note=label)
    sc.add(C_PISET, pi_value, 1,
           note=f"primary inputs of every tile 0x{pi_value:x}, held")
    for pair, wires in sorted(wire_faults.items()):
        for wire, kind in sorted(wires.items()):
            sc.add(C_CASC, pair, wire, kind,
                   note=f"pair {pair}->{(pair + 1) % params.n_tiles} wire "
                        f"{wire} {model.WIRE_FAULT_NAMES[kind]}")
    if locate is not None:
        sc.add(C_SERLOCCLR, note="clear the serial differences")
    for rnd, row in enumerate(loads):
        chain.capture(pis, wire_faults)
        ref.capture(pis, {})
        bits = chain.load_bits(row)
        parts = [bits[i:i + 32] for i in range(0, len(bits), 32)]
        for index, part in enumerate(parts):
            got = chain.shift(part)
            want = ref.shift(part)
            din = sum(bit << i for i, bit in enumerate(part))
            dout = sum((bit or 0) << i for i, bit in enumerate(got))
            known = sum(1 << i for i, bit in enumerate(got) if bit is not None)
            above = 0xFFFFFFFF & ~((1 << len(part)) - 1)
            bench.ser(model.SER_SCAN, din=din, length=len(part), target_dr=1,
                      capture=1 if index == 0 else 0,
                      update=1 if index == len(parts) - 1 else 0,
                      note=f"{label}: round {rnd} part {index}")
            sc.rd("SER_DOUT", dout, known | above,
                  note=f"round {rnd} part {index} received")
            if locate is not None:
                ref_word = sum((bit or 0) << i for i, bit in enumerate(want))
                sc.add(C_SERDIFF, 32 * index, len(part), ref_word, known,
                       note="against the fault-free ring")
        chain.update()
        ref.update()
    bench.upd = [list(tile.upd) for tile in chain.tiles]
    for tile, values in enumerate(bench.upd):
        drive = sum(bit << k for k, bit in enumerate(values))
        sc.add(C_OUTCHK, tile, drive, (1 << params.n_out) - 1,
               note=f"tile {tile} outputs from its update stages")
    if locate is not None:
        pair, wires = locate
        sc.add(C_SERLOC, pair, wires, note=f"locate the fault of pair {pair}")
    for pair, wires in sorted(wire_faults.items()):
        for wire in sorted(wires):
            sc.add(C_CASC, pair, wire, model.W_NONE, note="clear the wire")


def test_extest_serial(bench):
    """Serial EXTEST through the engine: every WBR over the daisy chain,
    the cascade wires tested serially, stuck and swapped wires located."""
    params = bench.params
    sc = bench.sc
    n_tiles = params.n_tiles
    rounds = bench.case.get("serial_rounds", 5)
    n_faults = bench.case.get("wire_faults", 4)
    pi_bits = params.n_in - params.casc_w
    bench.broadcast(model.OP_EXTEST)
    bench.readback()
    bench.mode_check(20)
    geometry = model.SerialWbrChain(params)
    for shift in range(geometry.length):
        cell = geometry.cascade_cell_at(shift)
        if cell is not None:
            sc.add(C_SERMAP, shift, cell[0], cell[1] + 1,
                   note=f"shift {shift} receives tile {cell[0]} wire {cell[1]}")
    serial_extest(bench, serial_loads(bench, rounds),
                  bench.rng.getrandbits(pi_bits), label="serial EXTEST, fault-free")
    serial_extest(bench, serial_loads(bench, rounds),
                  bench.rng.getrandbits(pi_bits),
                  label="serial EXTEST, fault-free, other primary inputs")
    kinds = [model.W_SA0, model.W_SA1, model.W_SWAP]
    pairs = [0, n_tiles - 1] + [bench.rng.randrange(n_tiles)
                                for _ in range(n_faults)]
    for index in range(n_faults):
        kind = kinds[index % 3]
        wire, wires = pick_wire(bench, kind)
        pair = pairs[index]
        serial_extest(bench, serial_loads(bench, rounds),
                      bench.rng.getrandbits(pi_bits),
                      wire_faults={pair: {wire: kind}}, locate=(pair, wires),
                      label=f"serial EXTEST, pair {pair} wire {wire} "
                            f"{model.WIRE_FAULT_NAMES[kind]}")
    sc.add(C_CASCFIG, 1, note="serial cascade fault figure")
    sc.add(C_PISET, 0, 0, note="primary inputs random again")
    bench.broadcast(model.OP_NORMAL)
    bench.readback()
    bench.mode_check(20)


def test_n64(bench):
    """Inward runs at the latency bound, at the bound with random STALL after
    record 0, with random latency and STALL inside it, beyond it, and one
    fault campaign run, at any N_TILES (the case sets 64)."""
    params = bench.params
    n_tiles = params.n_tiles
    pat_count = bench.case.get("pat_count", 4)
    all_tiles = bench.all_tiles
    bound = n_tiles - 2
    bench.broadcast(model.OP_INTEST)
    bench.readback()
    bench.mode_check(10)
    faults = bench.random_faults([1, n_tiles // 2, n_tiles - 2])
    bench.memcfg(bound, bound, 0)
    bench.run(pat_count, all_tiles, faults=faults, timing=RT_EXACT,
              figure=True, label=f"latency {bound}, the bound")
    # At the bound record 0 has no room for a STALL clock; every later record
    # is stalled at random (the prefetch covers them).
    bench.memcfg(bound, bound, bench.case.get("bound_stall_pct", 50),
                 after_first=True)
    bench.run(bench.case.get("bound_stall_patterns", pat_count), all_tiles,
              faults=faults, timing=RT_INSIDE, figure=True,
              label=f"latency {bound}, random STALL after record 0")
    bench.memcfg(1, bound // 2, bench.case.get("stall_pct", 20))
    bench.run(pat_count, all_tiles, faults=faults, timing=RT_INSIDE,
              figure=True, label="random latency and STALL inside the bound")
    beyond = n_tiles + 8
    bench.memcfg(beyond, beyond, 0)
    bench.run(pat_count, all_tiles, faults=bench.random_faults([0, n_tiles - 1]),
              timing=RT_STALLED, figure=True,
              label=f"latency {beyond}, beyond the bound")
    bench.memcfg(1, 1, 0)
    faulty = bench.rng.sample(range(n_tiles), bench.case.get("faulty", 40))
    bench.run(bench.case.get("campaign_patterns", 10), all_tiles,
              faults=bench.random_faults(sorted(faulty)), campaign=True,
              label=f"fault campaign run, {len(faulty)} faulty tiles")
    bench.sc.add(C_FIGURE, 0, 1, note="located faults of the run, logged")
    bench.readback()
    # STALL bursts of 2.5 * N_TILES clocks: more than three records of
    # prefetch hold at the bound, less than four.
    burst = 5 * n_tiles // 2
    prefetch_bursts(bench, 4, [(0, 0, 0, burst), (1, 0, n_tiles // 2, burst),
                               (2, 0, 0, burst)], None)


def test_saturation(bench):
    """A run long enough for one tile's fail count to saturate at 0xFFFF."""
    params = bench.params
    pat_count = bench.case.get("pat_count", 4700)
    bench.broadcast(model.OP_INTEST)
    bench.readback()
    tile = model.Tile(params, bench.chains)
    # Every core chain's tail and every core output stuck at 0: every bit
    # the tile unloads reads 0, so every compare of a lane expecting 1 fails.
    heavy = [(model.F_CELL, tile.offset[seg] + bench.chains[seg] - 1, 0)
             for seg in range(params.tam_w)]
    heavy += [(model.F_OUT, k, 0) for k in range(params.n_out)]
    faults = {1: heavy}
    faults.update(bench.random_faults([2]))
    # FAIL_SKIP 0xFFFF: the first-fail fields record the 65,536th failing
    # compare, the first one that sees the saturated count, and first_valid
    # keeps every later one out; a tile with fewer fails records none.
    skip = model.FAIL_COUNT_MAX
    patterns = bench.make_patterns(pat_count)
    contexts = bench.run(pat_count, bench.all_tiles, faults=faults,
                         patterns=patterns, fail_skip=skip, figure=True,
                         label="fail-count saturation run, FAIL_SKIP 0xFFFF")
    if contexts[1].fail_count != model.FAIL_COUNT_MAX:
        sys.exit(f"the case does not saturate: {contexts[1].fail_total} fails")
    if contexts[2].fail_count >= model.FAIL_COUNT_MAX:
        sys.exit("the light fault saturates too")
    fails = [row for row in patterns[0].compares(heavy) if row[2]]
    pat, beat, mask = fails[skip]
    ctx = contexts[1]
    if (ctx.first_valid, ctx.first_pattern, ctx.first_beat,
            ctx.first_mask) != (1, pat, beat, mask):
        sys.exit("model: the recorded fail is not the 65,536th")
    if contexts[2].first_valid or contexts[2].ctx0() != 1 << 31:
        sys.exit("model: the light tile records a fail")
    bench.faults_txt.append(f"tile 1: {contexts[1].fail_total} failing "
                            f"compares, count reads 0xFFFF, fail 65,536 "
                            f"recorded: pattern {pat} beat {beat} "
                            f"mask 0x{mask:02x}")
    # The two faulty tiles' contexts again, with their fail counts, and
    # first_valid and the recorded pattern and beat, as figures.
    for index in (1, 2):
        ctx = contexts[index]
        bench.sc.add(C_DIAGCHK, index, ctx.ctx0(), ctx.ctx1(),
                     4 | 8 | 2 | (ctx.ctx2() << 8),
                     note=f"tile {index} fail count "
                          f"({ctx.fail_total} failing compares)")


def find_fault(bench, pats, tile, accept, tries=3000):
    """A random single fault on `tile` whose compares [(pattern, beat,
    fail)] satisfy accept(rows)."""
    for _ in range(tries):
        faults = bench.random_faults([tile])[tile]
        rows = pats.compares(faults)
        if accept(rows):
            return faults, rows
    sys.exit(f"no fault on tile {tile} meets the case's condition")


def fail_count(rows):
    return sum(1 for _, _, fail in rows if fail)


def test_fail_walk(bench):
    """FAIL_SKIP: every fail of three faulty tiles listed by rerunning the
    same pattern set with FAIL_SKIP = 0, 1, 2, ..., and beyond the counts."""
    params = bench.params
    n_tiles = params.n_tiles
    pat_count = bench.case.get("pat_count", 6)
    all_tiles = bench.all_tiles
    bench.broadcast(model.OP_INTEST)
    bench.readback()
    patterns = bench.make_patterns(pat_count)
    pats = patterns[0]
    tiles = bench.rng.sample(range(n_tiles), 3)
    heavy_lo = bench.case.get("heavy_min", 8)
    heavy_hi = bench.case.get("heavy_max", 20)
    light_lo, light_hi = bench.case.get("light_min", 2), bench.case.get("light_max", 5)
    faults, counts = {}, {}
    for index, tile in enumerate(tiles):
        low, high = (heavy_lo, heavy_hi) if index == 0 else (light_lo, light_hi)
        faults[tile], rows = find_fault(
            bench, pats, tile, lambda rows, low=low, high=high:
            low <= fail_count(rows) <= high)
        counts[tile] = fail_count(rows)
        walk = [(pat, beat, fail) for pat, beat, fail in rows if fail]
        bench.expected_txt.append(
            f"fail list of tile {tile} ({counts[tile]} fails): "
            + ", ".join(f"p{pat} b{beat} 0x{fail:02x}" for pat, beat, fail in walk))
    if counts[tiles[0]] <= max(counts[tiles[1]], counts[tiles[2]]):
        sys.exit("the heavy tile does not have the most fails")
    top = max(counts.values())
    bench.sc.add(C_WALKFIG, 1, note="count the listed fails from here")
    for skip in range(top + 1):
        bench.run(pat_count, all_tiles, faults=faults, patterns=patterns,
                  fail_skip=skip, label=f"fail walk, FAIL_SKIP {skip}")
    bench.sc.add(C_WALKFIG, 0, sum(counts.values()),
                 note=f"{sum(counts.values())} fails listed")
    for skip in (top + 7, 0xFFFF):
        bench.run(pat_count, all_tiles, faults=faults, patterns=patterns,
                  fail_skip=skip, label=f"FAIL_SKIP {skip}, beyond every count")
    # FAIL_SKIP is latched at START: a write during a run changes nothing.
    def skip_mid_run(bench):
        bench.sc.add(C_WAIT, 40)
        bench.sc.wr("FAIL_SKIP", 1, note="FAIL_SKIP written during the run")
    bench.run(pat_count, all_tiles, faults=faults, patterns=patterns,
              fail_skip=0, during=skip_mid_run,
              label="FAIL_SKIP 0, written mid-run")
    bench.sc.rd("FAIL_SKIP", 1, 0xFFFF, note="FAIL_SKIP reads back")
    bench.run(pat_count, all_tiles, faults=faults, patterns=patterns,
              fail_skip=1, skip_written=False,
              label="FAIL_SKIP 1 from the mid-run write, at the next START")
    bench.run(pat_count, all_tiles, faults=faults, patterns=patterns,
              fail_skip=0, label="FAIL_SKIP 0 again")


def test_stop(bench):
    """Stop on fail: fault-free, at a model-chosen slot mid-run with a
    drained failing slot and an inactive faulty tile, at the last slot that
    still stops, one slot later (where the geometry allows), with FAIL_SKIP,
    and with random faults."""
    params = bench.params
    n_tiles = params.n_tiles
    latency = params.tam_latency
    pat_count = bench.case.get("pat_count", 4)
    shift_beats = bench.shift_beats
    beats = shift_beats + 1
    total = n_tiles * pat_count * beats
    all_tiles = bench.all_tiles
    bench.broadcast(model.OP_INTEST)
    bench.readback()

    def fails_at(pat, beat):
        return lambda rows: any(fail for p, b, fail in rows
                                if (p, b) == (pat, beat))

    bench.run(pat_count, all_tiles, stop=True, fail_skip=0, figure=True,
              label="stop on fail, fault-free: the normal run time")
    # Mid-run: nothing compared before (pattern 1, beat L/2); tile a and the
    # tile after it fail there (the second in a drained slot); tile c fails
    # only later; tile d, inactive, fails there too.
    target = (1, shift_beats // 2)
    patterns = bench.make_patterns(pat_count,
                                   keep=lambda pat, beat: (pat, beat) >= target)
    pats = patterns[0]
    tile_a = bench.rng.randrange(1, n_tiles - 2)
    tile_b = tile_a + 1
    tile_c = (tile_a + 2) % n_tiles
    tile_d = tile_a - 1
    faults = {}
    faults[tile_a], _ = find_fault(bench, pats, tile_a, fails_at(*target))
    faults[tile_b], _ = find_fault(bench, pats, tile_b, fails_at(*target))
    faults[tile_c], _ = find_fault(
        bench, pats, tile_c,
        lambda rows: not fails_at(*target)(rows) and fail_count(rows) > 0)
    faults[tile_d], _ = find_fault(bench, pats, tile_d, fails_at(*target))
    mask = all_tiles & ~(1 << tile_d)
    bench.run(pat_count, mask, faults=faults, patterns=patterns, stop=True,
              fail_skip=0, figure=True,
              label=f"stop at pattern {target[0]} beat {target[1]} tile {tile_a}")
    if bench.last_stop != n_tiles * (beats * target[0] + target[1]) + tile_a:
        sys.exit("model: the mid-run stop is not at the chosen slot")
    # The same with FAIL_SKIP 1.
    bench.run(pat_count, mask, faults=faults, patterns=patterns, stop=True,
              fail_skip=1, label="the same stop with FAIL_SKIP 1")
    mid = {"patterns": patterns, "faults": faults, "mask": mask}
    # Late: only the last shift beat compared. The last tile whose slot there
    # still stops the run, and, where the latency allows, the next one,
    # which does not.
    last = (pat_count - 1, shift_beats - 1)
    patterns = bench.make_patterns(pat_count,
                                   keep=lambda pat, beat: (pat, beat) == last)
    pats = patterns[0]
    base_slot = total - 2 * n_tiles
    stop_tile = min(n_tiles - 1, 2 * n_tiles - 3 - latency)
    cases = [(stop_tile, True)]
    if 2 * n_tiles - 2 - latency <= n_tiles - 1:
        cases.append((2 * n_tiles - 2 - latency, False))
    for tile, stops in cases:
        fault, _ = find_fault(bench, pats, tile, fails_at(*last))
        bench.run(pat_count, all_tiles, faults={tile: fault}, patterns=patterns,
                  stop=True, fail_skip=0, figure=True,
                  label=f"first fail at slot {base_slot + tile} of {total}: "
                        + ("the last that stops" if stops else "too late to stop"))
        if (bench.last_stop is not None) != stops:
            sys.exit("model: the late stop case is not where it should be")
    # Random faults on four tiles, the whole pattern set compared.
    patterns = bench.make_patterns(pat_count)
    faults = bench.random_faults(bench.rng.sample(range(n_tiles), 4))
    bench.run(pat_count, all_tiles, faults=faults, patterns=patterns,
              stop=True, fail_skip=0, label="stop on fail, random faults")
    # The same without STOP_ON_FAIL: the whole run.
    bench.run(pat_count, all_tiles, faults=faults, patterns=patterns,
              fail_skip=0, label="the same faults without stop on fail")
    # The mid-run stop behind stalls: the slave answers beyond the latency
    # bound, so the first slot waits for record 0 and the failing slot, the
    # stop and the end all come that many clocks later; STALL_CYCLES counts
    # exactly those clocks.
    beyond = n_tiles + 2
    bench.memcfg(beyond, beyond, 0)
    bench.run(pat_count, mid["mask"], faults=mid["faults"],
              patterns=mid["patterns"], stop=True, fail_skip=0,
              timing=RT_STALLED, stalls=model.prefill_stalls(params, beyond),
              figure=True,
              label=f"the mid-run stop at slave latency {beyond}, stalled")
    bench.memcfg(1, 1, 0)
    # A software abort around the mid-run stop edge S: taken at S - 1 or at
    # S it wins and the run is aborted; at S + 1 it is ignored and the run
    # ends stopped.
    for delta in (-1, 0, 1):
        bench.run(pat_count, mid["mask"], faults=mid["faults"],
                  patterns=mid["patterns"], stop=True, fail_skip=0,
                  abort_at=delta, figure=True,
                  label=f"the mid-run stop with an abort at S {delta:+d}")


def first_fail_at(bench, pats, slot):
    """A single fault on the tile of inward slot `slot` whose first failing
    compare is in that slot."""
    n_tiles = bench.params.n_tiles
    pat, beat = divmod(slot // n_tiles, bench.shift_beats + 1)
    if beat >= bench.shift_beats:
        sys.exit(f"model: slot {slot} is not a shift slot")

    def first_there(rows):
        fails = [(p, b) for p, b, fail in rows if fail]
        return bool(fails) and fails[0] == (pat, beat)
    return find_fault(bench, pats, slot % n_tiles, first_there)[0]


def test_stop_drain(bench):
    """Stop on fail around a stall of the issue stage (a record the pattern
    slave holds back): S at the stall's first clock, S inside a stall that
    began at If + 1 and at its last clock, one lost slot at each edge from
    If + 1 to If + 1 + TL, three lost slots before If; a SOFT_RESET taken at
    S and in each clock of the drain; a pin reset in each clock of the
    drain, each followed by a stopped run; a fetch ERR sampled at S - 1, S
    and S + 1.  The first failing slot k and a few later failing slots are
    placed by single faults whose first failing compare is there; nothing is
    compared outside their beats."""
    params = bench.params
    n_tiles = params.n_tiles
    latency = params.tam_latency
    pat_count = bench.case.get("pat_count", 4)
    shift_beats = bench.shift_beats
    beats = shift_beats + 1
    all_tiles = bench.all_tiles
    if shift_beats < 3 or pat_count < 2:
        sys.exit("stop_drain needs three shift beats and two patterns")
    bench.broadcast(model.OP_INTEST)
    bench.readback()

    def is_shift(slot):
        return (slot // n_tiles) % beats < shift_beats

    def setup(slots):
        """Patterns comparing only in the beats of `slots` (the first one is
        k) and faults failing first there, one tile each; a later slot whose
        tile is already taken, or that is no shift slot, is left out."""
        tiles, placed = set(), []
        for slot in slots:
            if is_shift(slot) and slot % n_tiles not in tiles:
                tiles.add(slot % n_tiles)
                placed.append(slot)
        wanted = {divmod(slot // n_tiles, beats) for slot in placed}
        patterns = bench.make_patterns(
            pat_count, keep=lambda pat, beat: (pat, beat) in wanted)
        faults = {slot % n_tiles: first_fail_at(bench, patterns[0], slot)
                  for slot in placed}
        return patterns, faults

    def run_case(label, slots, **options):
        patterns, faults = setup(slots)
        bench.drain_run(pat_count, all_tiles, faults, patterns, label,
                        **options)
        if bench.last_stop != slots[0]:
            sys.exit(f"model: {label}: the first failing slot is not {slots[0]}")
        return patterns, faults

    # The held record is pattern 1, shift beat 2; its beat's first slot is
    # due at edge T = I0 + hold_slot.
    hold_record = shift_beats + 2
    hold_slot = model.first_slot_of_record(params, hold_record, shift_beats)
    # S at T, the stall's first clock, held for good or for that clock.
    k = hold_slot - latency - 2
    for clocks in (None, 1):
        run_case("stop at the first clock of a stall"
                 + (", held for good" if clocks is None else ", one clock"),
                 [k, k + 1, hold_slot], hold=(hold_record, clocks))
    # A stall from If + 1 through S, held for good, and one whose last clock
    # is S: the held slot would issue at S + 1.
    k = hold_slot - 1
    for clocks in (None, latency + 2):
        run_case("stop inside a stall from If + 1"
                 + (", held for good" if clocks is None else ", ending at S"),
                 [k, hold_slot], hold=(hold_record, clocks))
    # One lost slot at If + 1 + m: STALL_CYCLES 1, S unchanged; at m = TL
    # the held slot would issue at S, where the stop wins.
    for m in range(latency + 1):
        k = hold_slot - 1 - m
        run_case(f"stop with one lost slot at If + 1 + {m}",
                 [k, hold_slot, hold_slot + 1], hold=(hold_record, 1))
    # Three lost slots before If add to the run time.
    k = hold_slot
    run_case("stop after three lost slots", [k, k + 1],
             hold=(hold_record, 3))
    # Resets in the drain: the first failing compare at pattern 1, shift
    # beat L / 2, tile 1, another in the last drained slot and one in the
    # first slot not issued.
    mid = n_tiles * (beats + shift_beats // 2) + 1
    mid_slots = [mid, mid + latency + 1, mid + latency + 2]
    for delta in range(latency + 3):
        run_case(f"SOFT_RESET taken at the stop edge {delta:+d}", mid_slots,
                 ctrl_at=(model.CTRL_SOFT_RESET, delta))
        bench.broadcast(model.OP_INTEST)
    for delta in range(1, latency + 3):
        patterns, faults = run_case(
            f"pin reset in the clock ending at S + {delta}", mid_slots,
            pin_reset_at=delta)
        bench.broadcast(model.OP_INTEST)
        bench.drain_run(pat_count, all_tiles, faults, patterns,
                        f"stopped run after the pin reset at S + {delta}")
    # A fetch ERR on the first record needed after S + 1, sampled at S - 1
    # (the abort at S wins), at S (the stop stands, FETCH_ERR and FAIL_ADDR
    # set) and at S + 1 (after the stop: ignored).
    err_record = next(
        rec for rec in range(pat_count * shift_beats)
        if model.first_slot_of_record(params, rec, shift_beats)
        >= mid + latency + 3)
    for delta in (-1, 0, 1):
        run_case(f"fetch ERR sampled at the stop edge {delta:+d}", mid_slots,
                 err_at=(err_record, delta))


def load_wbr(bench):
    """EXTEST, then one chain-long scan (CaptureWR first, UpdateWR last) that
    leaves every update stage and input cell at a random value away from
    the safe value; the testbench is told them.  Returns the chain model."""
    params = bench.params
    sc = bench.sc
    n_tiles = params.n_tiles
    bench.broadcast(model.OP_EXTEST)
    bench.readback()
    chain = model.SerialWbrChain(params, upd=bench.upd)
    out_mask = (1 << params.n_out) - 1
    in_mask = (1 << params.n_in) - 1
    loads = [(bench.rng.getrandbits(params.n_out) | 1) ^ (model.OUT_SAFE_WORD & out_mask)
             for _ in range(n_tiles)]
    in_loads = [(bench.rng.getrandbits(params.n_in) | 1) ^ (model.IN_SAFE_WORD & in_mask)
                for _ in range(n_tiles)]
    bits = chain.load_bits(loads, in_loads)
    parts = [bits[i:i + 32] for i in range(0, len(bits), 32)]
    for index, part in enumerate(parts):
        chain.shift(part)
        bench.ser(model.SER_SCAN, sum(bit << i for i, bit in enumerate(part)),
                  length=len(part), target_dr=1, capture=1 if index == 0 else 0,
                  update=1 if index == len(parts) - 1 else 0,
                  note=f"WBR load part {index}")
    chain.update()
    bench.upd = [list(tile.upd) for tile in chain.tiles]
    bench.in_loads = in_loads
    for tile in range(n_tiles):
        upd = sum(bit << k for k, bit in enumerate(bench.upd[tile]))
        if upd != loads[tile]:
            sys.exit("model: the WBR load missed an update stage")
        sc.add(C_WBRSET, tile, upd, in_loads[tile],
               note=f"tile {tile} update stages and input cells")
    return chain


# Instructions of the mode walks: every defined one and an undefined opcode.
WALK_OPCODES = [model.OP_NORMAL, model.OP_INTEST, model.OP_EXTEST,
                model.OP_ISOLATE, model.OP_BYPASS, 0x9]


def change_clocks(old_mode, new_mode):
    """Intermediate clocks (0 or 1) of a change; the model checks that every
    mux is safe in them."""
    clocks = model.mode_change(old_mode, new_mode)
    for pairs in clocks[:-1]:
        if [model.pair_source(pair) for pair in pairs] != [model.SRC_SAFE] * 2:
            sys.exit("model: an intermediate clock with a source not safe")
    return len(clocks) - 1


def watch_tiles(bench, opcodes, note):
    """Queue the watch's expectation for one WIR update that takes tile t
    from its instruction to opcodes[t]; returns (clocks with a tile in an
    intermediate clock, intermediate clocks summed over the tiles)."""
    sc = bench.sc
    news = [model.opcode_mode(op) for op in opcodes]
    transits = [change_clocks(old, new) for old, new in zip(bench.modes, news)]
    sc.add(C_WATCHNEXT, news[0], transits[0],
           note=f"{note}: tile 0 {news[0]}, {transits[0]} intermediate")
    for tile in range(1, bench.params.n_tiles):
        if (news[tile], transits[tile]) != (news[0], transits[0]):
            sc.add(C_WATCHTILE, tile, news[tile], transits[tile],
                   note=f"tile {tile} {news[tile]}, {transits[tile]} intermediate")
    return max(transits), sum(transits)


def tile_walk(bench):
    """Different instructions on different tiles at once: chain-long raw WIR
    scans (UpdateWR once, after the last part), tile t following the closed
    walk over every ordered pair from its own offset, so that every tile
    takes every pair once and each update mixes one-edge and two-edge
    changes.  The CaptureWR of each scan reads every tile's instruction
    back.  Returns (updates, clocks with a tile intermediate, tile
    intermediate clocks)."""
    n_tiles = bench.params.n_tiles
    walk = model.euler_circuit(WALK_OPCODES, model.OP_EXTEST)[:-1]
    offsets = [(5 * tile) % len(walk) for tile in range(n_tiles)]
    if n_tiles <= len(walk) and len(set(offsets)) != n_tiles:
        sys.exit("model: two tiles on the same walk offset")
    updates, clocks, tile_clocks = 0, 0, 0
    for step in range(len(walk) + 1):
        opcodes = [walk[(offsets[tile] + step) % len(walk)]
                   for tile in range(n_tiles)]
        longest, total = watch_tiles(bench, opcodes, f"per-tile load {step}")
        bench.wir_scan(opcodes, readback=True)
        updates += 1
        clocks += longest
        tile_clocks += total
    return updates, clocks, tile_clocks


def bypass_state(bench, check):
    """The model's bypass registers to the watch (with check, the watch's
    own tracking must agree)."""
    for tile, value in enumerate(bench.bypass):
        if value is None:
            sys.exit(f"model: tile {tile}'s bypass register is not known")
        bench.sc.add(C_BYPASS, tile, value, 1 if check else 0,
                     note=f"tile {tile} bypass register {value:02x}")


def bypass_run(bench, opcodes, mask, first_expected, label):
    """Per-tile opcodes of BYPASS, an undefined opcode, NORMAL and ISOLATE
    by one raw WIR scan, then an inward run on the TAM: in BYPASS each shift
    slot samples the bypass register (the previous shift's WPI) and loads
    the beat's stimulus, in NORMAL and ISOLATE WPO is 0 whatever the
    strobes do.  The records expect the previous beat's stimulus on every
    lane (first_expected in the first beat), so each tile's context is a
    TAM wiring check of its own against the model."""
    params = bench.params
    sc = bench.sc
    lanes = params.lanes
    pat_count, shift_beats = 3, 4
    watch_tiles(bench, opcodes, label)
    bench.wir_scan(opcodes, readback=True)
    stim, expected, masks = [], [], []
    previous = first_expected
    words = []
    for _ in range(pat_count):
        stim_row, exp_row = [], []
        for _ in range(shift_beats):
            value = bench.rng.randrange(1, lanes + 1)
            while value == previous:
                value = bench.rng.randrange(1, lanes + 1)
            stim_row.append(value)
            exp_row.append(previous)
            words.append(value | (previous << 8) | (lanes << 16)
                         | (bench.rng.getrandbits(8) << 24))
            previous = value
        stim.append(stim_row)
        expected.append(exp_row)
        masks.append([lanes] * shift_beats)
    base = bench.alloc(len(words))
    for index, word in enumerate(words):
        bench.mem[base + index] = word
    compares, after = model.bypass_compares(params, stim, expected, masks,
                                            bench.modes, mask, bench.bypass)
    sc.add(C_PRINT, len(sc.cmds), note=label)
    bench.program(base, pat_count, mask, shift_beats=shift_beats)
    bench.start()
    run_time = params.run_time(pat_count, shift_beats)
    sc.add(C_WAITIRQ, 4 * run_time + 4000, note="wait for DONE")
    sc.add(C_RUNTIME, run_time, RT_EXACT, bench.lat[1], bench.lat[2],
           note=f"run time {run_time}")
    contexts = {tile: model.context_of(rows) for tile, rows in compares.items()}
    fail = sum(1 << tile for tile, ctx in contexts.items() if ctx.fail)
    passing = [tile for tile, ctx in sorted(contexts.items()) if not ctx.fail]
    for tile, ctx in sorted(contexts.items()):
        bench.expected_txt.append(
            f"{label} tile {tile} opcode {opcodes[tile]:x} bypass "
            f"{bench.bypass[tile]:02x}->{after[tile]:02x}: "
            f"ctx0={ctx.ctx0():08x} ctx1={ctx.ctx1():08x}")
    sc.rd("STATUS", model.ST_RUN_END | (model.ST_ANY_FAIL if fail else 0),
          0xFF, note="STATUS after the run")
    sc.rd("ERROR", 0, model.ERR_ALL)
    bench.check_maps(fail, 0, mask, mask)
    sc.add(C_STROBECHK, pat_count, shift_beats, mask & 0xFFFFFFFF, mask >> 32,
           note="strobes per tile")
    bench.check_contexts(contexts)
    bench.expected_txt.append(f"{label}: passing tiles {passing}")
    bench.bypass = after
    bypass_state(bench, check=True)


def bypass_runs(bench):
    """Three bypass runs with the instructions moved between the tiles:
    registers loaded in BYPASS, then held (WPO 0) in NORMAL and ISOLATE
    through a run's strobes, then shown again in BYPASS; two tiles are out
    of every run."""
    n_tiles = bench.params.n_tiles
    kinds = [model.OP_BYPASS, 0x9, model.OP_NORMAL, model.OP_ISOLATE]
    # Two tiles sit out every run, one low and one high in the order; at
    # the default size tiles 5 and 10, at the smallest tiles 1 and 2.
    left_out = (5, n_tiles - 6) if n_tiles >= 12 else (1, n_tiles - 2)
    mask = bench.all_tiles & ~((1 << left_out[0]) | (1 << left_out[1]))
    updates = 0
    for rnd, shift in enumerate((0, 2, 0)):
        opcodes = [kinds[(tile + shift) % len(kinds)] for tile in range(n_tiles)]
        bypass_run(bench, opcodes, mask, bench.bypass[0], f"bypass run {rnd}")
        updates += 1
    return updates


def test_modes(bench):
    """Glitch-free mode change: a sequence of broadcasts through every
    ordered pair of instructions (an undefined opcode among them), then
    per-tile loads that walk every tile through every pair with the tiles
    on different pairs at once, then runs on the TAM with tiles in BYPASS,
    NORMAL and ISOLATE; every tile's outputs, core inputs, clock and scan
    enable and WPO checked every clock, with the WBR loaded with known
    values so that every source shows."""
    sc = bench.sc
    n_tiles = bench.params.n_tiles
    load_wbr(bench)
    # Every ordered pair of instructions, self-changes included.
    walk = model.euler_circuit(WALK_OPCODES, model.OP_EXTEST)
    sc.add(C_WATCH, 1, model.MODE_EXTEST, note="watch every clock from here")
    bypass_state(bench, check=False)
    transits = 0
    for old, new in zip(walk, walk[1:]):
        clocks = change_clocks(model.opcode_mode(old), model.opcode_mode(new))
        transits += clocks
        sc.add(C_WATCHNEXT, model.opcode_mode(new), clocks,
               note=f"{old:x} -> {new:x}: {clocks + 1} edge(s)")
        bench.broadcast(new)
        sc.add(C_WAIT, 3)
    changes = len(walk) - 1
    tile_clocks = transits * n_tiles
    updates, clocks, per_tile = tile_walk(bench)
    changes += updates
    transits += clocks
    tile_clocks += per_tile
    # The bypass runs start from every tile in NORMAL: no intermediate clock.
    watch_tiles(bench, [model.OP_NORMAL] * n_tiles, "broadcast NORMAL")
    bench.broadcast(model.OP_NORMAL)
    changes += 1 + bypass_runs(bench)
    sc.add(C_WATCH, 0, tile_clocks, changes, transits,
           note=f"{changes} changes, {transits} clocks with a tile "
                f"intermediate, {tile_clocks} tile intermediate clocks")
    bench.readback()
    bench.mode_check(20)


def ext_push(bench, action, data=0, expect=None, note=""):
    bench.sc.add(C_EXTPUSH, action, data, 0 if expect is None else 1,
                 expect or 0, note=note)


def ext_push_wir(bench, opcode, expect_opcode=None, note=""):
    """N_TILES * 4 external WIR shifts loading `opcode` into every tile; with
    expect_opcode, WSO checked against that opcode's chain bits."""
    params = bench.params
    bits = model.wir_bits(params, [opcode] * params.n_tiles)
    want = (model.wir_bits(params, [expect_opcode] * params.n_tiles)
            if expect_opcode is not None else [None] * len(bits))
    for index, (bit, expect) in enumerate(zip(bits, want)):
        ext_push(bench, WSC_IDLE | WSC_SELECT_WIR | WSC_SHIFT, bit, expect,
                 note=f"{note} shift {index}" if index == 0 else "")


def watch_next(bench, old_mode, targets, note):
    """Queue the watch's expectation for a WIR update: the pairs must be safe
    in every intermediate clock."""
    clocks = model.select_walk(old_mode, targets)
    for pairs in clocks[:-1]:
        if [model.pair_source(pair) for pair in pairs] != [model.SRC_SAFE] * 2:
            sys.exit("model: an intermediate clock with a source not safe")
    bench.sc.add(C_WATCHNEXT, targets[-1], len(clocks) - 1,
                 note=f"{note}: {len(clocks) - 1} intermediate clock(s)")
    return len(clocks) - 1


def test_modes_ext(bench):
    """The intermediate clock of a two-edge change with WSC actions in it,
    through the external WSC source (one action a clock, back to back): a
    CaptureWR there reads the new instruction, WRSTN there ends in NORMAL two
    edges later, and a data-register shift there moves nothing."""
    params = bench.params
    sc = bench.sc
    n_tiles = params.n_tiles
    chain = load_wbr(bench)
    sc.wr("WSC_SEL", 1, note="the wrappers' WSC from the external source")
    sc.add(C_WATCH, 1, model.MODE_EXTEST, note="watch every clock from here")
    transits = 0
    changes = 0
    # EXTEST -> INTEST with CaptureWR in the intermediate clock: the shift
    # that follows reads INTEST out of every tile.
    transits += watch_next(bench, model.MODE_EXTEST, [model.MODE_INTEST],
                           "EXTEST -> INTEST")
    transits += watch_next(bench, model.MODE_INTEST, [model.MODE_INTEST],
                           "INTEST -> INTEST")
    changes += 2
    ext_push_wir(bench, model.OP_INTEST, note="INTEST")
    ext_push(bench, WSC_IDLE | WSC_SELECT_WIR | WSC_UPDATE, note="UpdateWR")
    ext_push(bench, WSC_IDLE | WSC_SELECT_WIR | WSC_CAPTURE,
             note="CaptureWR in the intermediate clock")
    ext_push_wir(bench, model.OP_INTEST, expect_opcode=model.OP_INTEST,
                 note="read back")
    ext_push(bench, WSC_IDLE | WSC_SELECT_WIR | WSC_UPDATE, note="UpdateWR")
    sc.add(C_EXTRUN, note="run the external sequence")
    # INTEST -> EXTEST with WRSTN low in the intermediate clock: two
    # intermediate clocks, then NORMAL; the update stages take their safe
    # values.
    transits += watch_next(bench, model.MODE_INTEST,
                           [model.MODE_EXTEST, model.MODE_NORMAL],
                           "INTEST -> EXTEST, WRSTN in the intermediate clock")
    changes += 1
    ext_push_wir(bench, model.OP_EXTEST, note="EXTEST")
    ext_push(bench, WSC_IDLE | WSC_SELECT_WIR | WSC_UPDATE, note="UpdateWR")
    ext_push(bench, WSC_WRSTN_LOW, note="WRSTN low in the intermediate clock")
    sc.add(C_EXTRUN, note="run the external sequence")
    bench.wrappers_reset()
    for tile in range(n_tiles):
        sc.add(C_WBRSET, tile, model.OUT_SAFE_WORD & ((1 << params.n_out) - 1),
               bench.in_loads[tile], note=f"tile {tile} update stages safe")
    for tile in chain.tiles:
        tile.upd = [(model.OUT_SAFE_WORD >> k) & 1 for k in range(params.n_out)]
    # NORMAL -> ISOLATE, then ISOLATE -> EXTEST with data-register shifts
    # from the intermediate clock on: the first moves nothing, the rest shift
    # the boundary registers, whose tail leaves on WSO.
    transits += watch_next(bench, model.MODE_NORMAL, [model.MODE_ISOLATE],
                           "NORMAL -> ISOLATE")
    transits += watch_next(bench, model.MODE_ISOLATE, [model.MODE_EXTEST],
                           "ISOLATE -> EXTEST")
    changes += 2
    ext_push_wir(bench, model.OP_ISOLATE, note="ISOLATE")
    ext_push(bench, WSC_IDLE | WSC_SELECT_WIR | WSC_UPDATE, note="UpdateWR")
    ext_push_wir(bench, model.OP_EXTEST, note="EXTEST")
    ext_push(bench, WSC_IDLE | WSC_SELECT_WIR | WSC_UPDATE, note="UpdateWR")
    shifts = [bench.rng.getrandbits(1) for _ in range(32)]
    received = [None] + chain.shift(shifts[1:])
    for index, (bit, expect) in enumerate(zip(shifts, received)):
        ext_push(bench, WSC_IDLE | WSC_SHIFT, bit, expect,
                 note="ShiftWR in the intermediate clock" if index == 0 else "")
    sc.add(C_EXTRUN, note="run the external sequence")
    # EXTEST -> NORMAL, then the engine takes the WSC back.
    transits += watch_next(bench, model.MODE_EXTEST, [model.MODE_NORMAL],
                           "EXTEST -> NORMAL")
    changes += 1
    ext_push_wir(bench, model.OP_NORMAL, note="NORMAL")
    ext_push(bench, WSC_IDLE | WSC_SELECT_WIR | WSC_UPDATE, note="UpdateWR")
    sc.add(C_EXTRUN, note="run the external sequence")
    sc.add(C_WATCH, 0, transits * n_tiles, changes, transits,
           note=f"{changes} changes, {transits} intermediate clocks")
    sc.wr("WSC_SEL", 0, note="the WSC back to the engine")
    bench.opcodes = [model.OP_NORMAL] * n_tiles
    bench.modes = [model.MODE_NORMAL] * n_tiles
    bench.readback()
    bench.mode_check(20)


def test_outward(bench):
    params = bench.params
    sc = bench.sc
    pat_count = bench.case.get("pat_count", 6)
    n_faults = bench.case.get("wire_faults", 12)
    all_tiles = bench.all_tiles
    outward_setup(bench)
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
    # Stop on fail in an outward run: a stuck wire stops the run at the
    # receiving tile's first failing compare; the fault is still located.
    kind = kinds[bench.rng.randrange(2)]
    pair = bench.rng.randrange(params.n_tiles)
    wire = bench.rng.randrange(params.casc_w)
    bench.outward_run(pat_count, all_tiles, wire_faults={pair: {wire: kind}},
                      locate=(pair, 1 << wire), stop=True, figure=True,
                      label=f"outward run with stop on fail, pair {pair} wire "
                            f"{wire} {model.WIRE_FAULT_NAMES[kind]}")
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
    bench.wrappers_reset()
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
    bench.wrappers_reset()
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
         "outward": test_outward, "wsc_ext": test_wsc_ext,
         "outward_multi": test_outward_multi,
         "extest_serial": test_extest_serial, "n64": test_n64,
         "saturation": test_saturation, "fail_walk": test_fail_walk,
         "stop": test_stop, "stop_drain": test_stop_drain,
         "modes": test_modes,
         "modes_ext": test_modes_ext}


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
