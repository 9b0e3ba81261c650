"""Reference model of herd_tam_tap, written from the specification.

The 16-state TAP controller of IEEE 1149.1 (the standard's state diagram),
shortest TMS paths between states, and the walks the unit test replays.
Standard library only.
"""

from collections import deque

# States of the IEEE 1149.1 TAP controller.
STATES = (
    "TEST_LOGIC_RESET", "RUN_TEST_IDLE",
    "SELECT_DR_SCAN", "CAPTURE_DR", "SHIFT_DR", "EXIT1_DR", "PAUSE_DR",
    "EXIT2_DR", "UPDATE_DR",
    "SELECT_IR_SCAN", "CAPTURE_IR", "SHIFT_IR", "EXIT1_IR", "PAUSE_IR",
    "EXIT2_IR", "UPDATE_IR",
)
(TLR, RTI, SEL_DR, CAP_DR, SHIFT_DR, EXIT1_DR, PAUSE_DR, EXIT2_DR, UPD_DR,
 SEL_IR, CAP_IR, SHIFT_IR, EXIT1_IR, PAUSE_IR, EXIT2_IR, UPD_IR) = range(16)

# Next state for TMS = 0 and TMS = 1 at a TCK rising edge.
NEXT = {
    TLR: (RTI, TLR),
    RTI: (RTI, SEL_DR),
    SEL_DR: (CAP_DR, SEL_IR),
    CAP_DR: (SHIFT_DR, EXIT1_DR),
    SHIFT_DR: (SHIFT_DR, EXIT1_DR),
    EXIT1_DR: (PAUSE_DR, UPD_DR),
    PAUSE_DR: (PAUSE_DR, EXIT2_DR),
    EXIT2_DR: (SHIFT_DR, UPD_DR),
    UPD_DR: (RTI, SEL_DR),
    SEL_IR: (CAP_IR, TLR),
    CAP_IR: (SHIFT_IR, EXIT1_IR),
    SHIFT_IR: (SHIFT_IR, EXIT1_IR),
    EXIT1_IR: (PAUSE_IR, UPD_IR),
    PAUSE_IR: (PAUSE_IR, EXIT2_IR),
    EXIT2_IR: (SHIFT_IR, UPD_IR),
    UPD_IR: (RTI, SEL_DR),
}


def next_state(state, tms):
    return NEXT[state][tms & 1]


def path(src, dst):
    """Shortest TMS sequence from src to dst (empty when equal)."""
    if src == dst:
        return []
    seen = {src: None}
    todo = deque([src])
    while todo:
        state = todo.popleft()
        for tms in (0, 1):
            nxt = NEXT[state][tms]
            if nxt not in seen:
                seen[nxt] = (state, tms)
                if nxt == dst:
                    seq = []
                    while seen[nxt] is not None:
                        nxt, bit = seen[nxt]
                        seq.append(bit)
                    return seq[::-1]
                todo.append(nxt)
    raise ValueError("unreachable state")


def reset_holds():
    """Five TCKs with TMS high reach Test-Logic-Reset from every state."""
    for state in range(16):
        cur = state
        for _ in range(5):
            cur = next_state(cur, 1)
        if cur != TLR:
            return False
    return True


def transition_tour():
    """A TMS sequence from Test-Logic-Reset that takes each of the 32
    transitions at least once: for each (state, tms), the shortest path
    from the current state to it, then the transition itself."""
    tms_seq = []
    cur = TLR
    for state in range(16):
        for tms in (0, 1):
            seq = path(cur, state) + [tms]
            for bit in seq:
                cur = next_state(cur, bit)
            tms_seq += seq
    return tms_seq


def covered(start, tms_seq):
    """The (state, tms) transitions a TMS sequence takes from start."""
    taken = set()
    cur = start
    for bit in tms_seq:
        taken.add((cur, bit))
        cur = next_state(cur, bit)
    return taken


# Opcodes (specification, "Instruction register"); BYPASS is all ones and
# every opcode not listed.
OP_EXTEST, OP_SAMPLE, OP_IDCODE, OP_WIR_SCAN, OP_WDR_SCAN, OP_CTL_ACCESS = (
    0x00, 0x01, 0x02, 0x04, 0x05, 0x06)
DEFINED_OPS = (OP_EXTEST, OP_SAMPLE, OP_IDCODE, OP_WIR_SCAN, OP_WDR_SCAN,
               OP_CTL_ACCESS)


def decode(opcode, ir_w):
    """Instruction an opcode selects (undefined opcodes act as BYPASS)."""
    if opcode in DEFINED_OPS and opcode != (1 << ir_w) - 1:
        return opcode
    return "BYPASS"


class Controller:
    """The controller and the instruction register, one TCK at a time, and
    what the pins and enables show for it: enough to tell states apart.
    TDI is the bit presented with each TMS."""

    def __init__(self, ir_w, state=TLR, ir_shift=0, ir=OP_IDCODE):
        self.ir_w = ir_w
        self.state = state
        self.ir_shift = ir_shift
        self.ir = ir

    def copy(self, state=None):
        return Controller(self.ir_w, self.state if state is None else state,
                          self.ir_shift, self.ir)

    def step(self, tms, tdi=0, forced=None):
        """One TCK cycle; returns what it shows: WRSTN low, TDO enabled and
        the IR bit on TDO, the DR enables of an instruction that has them
        (pad register or WSC), and the instruction after an Update-IR. With
        forced, the controller goes to that state instead (a faulty step)."""
        ir_w = self.ir_w
        instr = decode(self.ir, ir_w)
        visible = instr in (OP_EXTEST, OP_SAMPLE, OP_WIR_SCAN, OP_WDR_SCAN)
        before = self.state
        if before == CAP_IR:
            self.ir_shift = 1
        elif before == SHIFT_IR:
            self.ir_shift = (self.ir_shift >> 1) | ((tdi & 1) << (ir_w - 1))
        capture = visible and before == CAP_DR
        shift = visible and before == SHIFT_DR
        self.state = next_state(before, tms) if forced is None else forced
        after = self.state
        if after == TLR:
            self.ir = OP_IDCODE
        if after == UPD_IR:
            self.ir = self.ir_shift
        update = visible and after == UPD_DR
        tdo_ir = self.ir_shift & 1 if after == SHIFT_IR else None
        return (after == TLR, after in (SHIFT_DR, SHIFT_IR), tdo_ir, capture,
                shift, update, decode(self.ir, ir_w))

    def run(self, tms_seq, tdi_seq=None):
        tdi_seq = tdi_seq or [0] * len(tms_seq)
        return [self.step(tms, tdi) for tms, tdi in zip(tms_seq, tdi_seq)]


def ir_load(opcode, ir_w):
    """TMS and TDI from Run-Test/Idle through Shift-IR (opcode LSB first),
    Update-IR, back to Run-Test/Idle."""
    tms = [1, 1, 0, 0] + [0] * (ir_w - 1) + [1, 1, 0]
    tdi = [0, 0, 0, 0] + [(opcode >> i) & 1 for i in range(ir_w)] + [0, 0]
    return tms, tdi


def _sequences(max_len):
    """Every TMS sequence of 1 to max_len bits, shortest first."""
    frontier = [[]]
    for _ in range(max_len):
        frontier = [seq + [tms] for seq in frontier for tms in (0, 1)]
        yield from frontier


def _observe(src, tms, target, seq):
    """What the pins show from src's registers and state: the step with
    this TMS ending in target (the right next state or a faulty one), then
    the TMS sequence seq with TDI 0."""
    ctrl = src.copy()
    return [ctrl.step(tms, 0, forced=target)] + ctrl.run(seq)


def inseparable(src, tms, max_len=6):
    """Faulty targets of src's transition with this TMS that no TMS
    sequence up to max_len (TDI 0) tells apart from the right one, e.g.
    Run-Test/Idle and Update-DR under IDCODE, whose update does nothing
    visible."""
    right = next_state(src.state, tms)
    left = {s for s in range(16) if s != right}
    for seq in [[]] + list(_sequences(max_len)):
        want = _observe(src, tms, right, seq)
        left = {s for s in left if _observe(src, tms, s, seq) == want}
        if not left:
            break
    return left


def distinguishing_suffixes(src, tms, exclude=(), max_len=6):
    """TMS sequences (TDI 0), each run after src's transition with this TMS
    in a replay of its own, such that for every faulty target but those in
    exclude some sequence makes the pins show something else (a state such
    as Exit1-DR needs two: Pause-DR looks like it after TMS 0, Exit2-DR
    after TMS 1). Chosen greedily, shortest first."""
    right = next_state(src.state, tms)
    left = {s for s in range(16) if s != right and s not in exclude}
    chosen = []
    candidates = [[]] + list(_sequences(max_len))
    while left:
        best, best_split = None, set()
        for seq in candidates:
            want = _observe(src, tms, right, seq)
            split = {s for s in left if _observe(src, tms, s, seq) != want}
            if len(split) > len(best_split):
                best, best_split = seq, split
        if best is None:
            return None
        chosen.append(best)
        left -= best_split
    return chosen or [[]]


def _prefix(ir_w, base, via_reset, state):
    """TMS and TDI from any state to `state`: five TMS-high TCKs, an IR load
    of `base`, optionally a pass through Test-Logic-Reset (IR IDCODE, while
    the shift stage keeps `base`, so that an Update-IR would show), and the
    shortest path."""
    load_tms, load_tdi = ir_load(base, ir_w)
    tms = [1] * 5 + [0] + load_tms
    tdi = [0] * 6 + load_tdi
    if via_reset:
        tms += [1, 1, 1]
        tdi += [0, 0, 0]
        route = path(TLR, state)
    else:
        route = path(RTI, state)
    return tms + route, tdi + [0] * len(route)


def transition_segments(ir_w, max_len=6):
    """Replays that check each of the 32 transitions: TMS and TDI words from
    any state to the transition's source (a prefix of _prefix), the
    transition, and a suffix; together the replays of one transition make
    the pins tell its target from every faulty target they can tell apart
    at all. Returns (state, tms, tms words, tdi words, inseparable faulty
    targets) for each replay."""
    variants = [(base, via) for via in (False, True)
                for base in (OP_SAMPLE, OP_EXTEST, OP_WIR_SCAN)]
    segments = []
    for state in range(16):
        for tms in (0, 1):
            right = next_state(state, tms)
            setups = []
            for base, via in variants:
                head_tms, head_tdi = _prefix(ir_w, base, via, state)
                ctrl = Controller(ir_w)
                ctrl.run(head_tms, head_tdi)
                if ctrl.state != state:
                    raise AssertionError("path model")
                alone = inseparable(ctrl, tms, max_len)
                setups.append((ctrl, head_tms, head_tdi,
                               set(range(16)) - alone - {right}))
            everything = set().union(*(sep for *_, sep in setups))
            left = set(everything)
            while left:
                ctrl, head_tms, head_tdi, sep = max(
                    setups, key=lambda setup: len(setup[3] & left))
                exclude = set(range(16)) - (sep & left)
                for suffix in distinguishing_suffixes(ctrl, tms, exclude,
                                                      max_len):
                    segments.append((state, tms, head_tms + [tms] + suffix,
                                     head_tdi + [0] * (1 + len(suffix)),
                                     set(range(16)) - everything - {right}))
                left -= sep
    return segments


TOUR_WORDS = 8192


def write_tour(path_name, ir_w):
    """The transition tour as $readmemh words: bit 0 TMS, bit 1 TDI,
    bit 4 first TCK of a segment; a word of 0xFF ends it."""
    words = []
    for _, _, tms_seq, tdi_seq, _ in transition_segments(ir_w):
        for index, (tms, tdi) in enumerate(zip(tms_seq, tdi_seq)):
            words.append(tms | (tdi << 1) | (16 if index == 0 else 0))
    words.append(0xFF)
    if len(words) > TOUR_WORDS:
        raise ValueError("tour longer than the testbench's buffer")
    # Padded to the testbench's buffer, so that $readmemh reads it whole.
    words += [0xFF] * (TOUR_WORDS - len(words))
    with open(path_name, "w") as out:
        out.write("\n".join(f"{w:02x}" for w in words) + "\n")
    return sum(1 for w in words if w != 0xFF)


def main():
    import argparse
    parser = argparse.ArgumentParser(description="TAP unit-test inputs")
    parser.add_argument("--ir-w", type=int, default=4)
    parser.add_argument("--out", help="run folder for tour.hex")
    args = parser.parse_args()
    if not reset_holds():
        raise SystemExit("five TMS-high TCKs do not reach Test-Logic-Reset")
    tour = transition_tour()
    if len(covered(TLR, tour)) != 32:
        raise SystemExit("tour misses a transition")
    segments = transition_segments(args.ir_w)
    if {seg[:2] for seg in segments} != {(s, t) for s in range(16)
                                         for t in (0, 1)}:
        raise SystemExit("segments miss a transition")
    for state, tms, _, _, same in segments:
        if same:
            print(f"{STATES[state]} TMS {tms} -> "
                  f"{STATES[next_state(state, tms)]}: the pins cannot tell it "
                  f"from {', '.join(STATES[s] for s in sorted(same))} "
                  f"(the unit test's state-register comparison checks it)")
    if args.out:
        count = write_tour(args.out + "/tour.hex", args.ir_w)
        print(f"tour.hex: 32 transitions, {count} TCKs")


if __name__ == "__main__":
    main()
