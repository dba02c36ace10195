#!/usr/bin/env python3
"""Write the fi_loops unit-test cases: a script of commands and loop inputs,
each anchored after a number of timeline events, and the events, NCO and slip
commands, report records and loop readbacks expected from the bit-true model."""

import argparse
import os
import random

import front_model as model

BASE = 0xFFFFF000
BUSY_CYCLES = 3


class Case:
    """Builds a script while running the model, so that later commands can
    depend on the model state (event starts, symbol records, the loop frequency)."""

    def __init__(self, name, cfg, seed):
        self.name = name
        self.cfg = cfg
        self.loops = model.Loops(cfg)
        self.rng = random.Random(seed)
        self.script = []
        self.outputs = []
        self.checks = []
        self.events = []
        self.true_cfo = 0.0
        self.true_time = 0.0

    # commands, applied to the model at once
    def act(self, kind, *args):
        if kind == "est" and len(args) == 6:
            args = args + (model.METRIC_REAL,)
        self.script.append((len(self.events), kind, args))
        loops = self.loops
        if kind == "cfg":
            scs, log2n, n_prb, backoff, afc_gain, tim_gain, loop_en, step = args
            cfg = loops.cfg
            cfg.scs, cfg.log2n, cfg.n_prb, cfg.backoff = scs, log2n, n_prb, backoff
            cfg.afc_gain, cfg.tim_gain, cfg.loop_en, cfg.step = afc_gain, tim_gain, loop_en, step
        elif kind == "nco":
            word = loops.fw_nco(args[0])
            if word is not None:
                self.outputs.append(("N", word))
        elif kind == "place":
            loops.place(*args)
        elif kind == "placeat":
            if loops.running:
                loops.event(abort=True)
            loops.place(*args[1:])
        elif kind == "stopat":
            if loops.running:
                loops.event(abort=True)
            loops.stop()
        elif kind == "stop":
            loops.stop()
        elif kind == "renum":
            loops.renum(args[0])
        elif kind == "est":
            loops.estimate(*args)
        elif kind == "pil":
            loops.pilot_cfo(*args)
        elif kind == "fpt":
            loops.first_path(*args)
        elif kind == "acq":
            loops.acquisition(*args)
        elif kind == "ready":
            loops.rep.set_ready(bool(args[0]))
        elif kind == "check":
            self.checks.append((loops.afc_word(), loops.tim_err()))
        elif kind == "flush":
            self.outputs.append(("N", loops.flush()))
        elif kind not in ("idle", "running"):
            raise ValueError(kind)

    def burst(self, items):
        """Estimates one a cycle from a few cycles after the trigger of the next event, while
        the sequencer computes it. The script keeps them before that event and the model takes
        them after it. The estimate queue is empty at the start, so the first two estimates
        that are not late enter it, and any later one finds it full."""
        anchor = len(self.events)
        self.script.append((anchor, "busy", (BUSY_CYCLES,)))
        for args in items:
            self.script.append((anchor, "estq", args))
        self.run(1)
        queued = 0
        for args in items:
            late = args[6] == 0 and not args[4]
            if late or queued < 2:
                self.loops.estimate(*args)
                queued += 0 if late else 1
            else:
                self.loops.full_drop(0)

    def run(self, count):
        for _ in range(count):
            assert self.loops.running
            out = self.loops.event()
            self.events.append((out, self.loops.last_record))
            self.outputs.append(("E", out))

    def last_start(self):
        return self.events[-1][0]["start"]

    # synthetic loop inputs from a true frequency and timing
    def estimate_args(self, k, gate=1, noise=0.0):
        out, record = self.events[k]
        slip, fn, _, _ = record
        residual = self.true_cfo - model.wrap(fn & model.MASK32, 32) / 2.0**24 + self.rng.gauss(0, noise)
        residual -= round(residual)
        cfo = max(-32768, min(32767, int(round(residual * 65536))))
        time = int(round(self.true_time)) - model.wrap(slip, 16)
        time = max(-128, min(127, time))
        return (out["sym"], out["slot"], time & 0xFF, cfo & 0xFFFF, gate, out["epoch"], model.METRIC_REAL)

    def estimate_for(self, k, gate=1, noise=0.0):
        self.act("est", *self.estimate_args(k, gate, noise))

    def late_args(self, k):
        out = self.events[k][0]
        return (out["sym"], out["slot"], 0, 0, 0, out["epoch"], 0)

    def span(self, k, distance):
        """Events of the symbols before event k in its slot and placement, at most
        distance of them, earliest first."""
        out = self.events[k][0]
        found = []
        j = k - 1
        while j >= 0 and len(found) < distance:
            prev = self.events[j][0]
            if (prev["slot"], prev["epoch"], prev["sym"]) != (out["slot"], out["epoch"], out["sym"] - len(found) - 1):
                break
            found.insert(0, j)
            j -= 1
        return found

    # a pilot cfo is measured between two rs pages, which the nco and the cpe rotation
    # corrected by the frequency of every symbol between them
    def pilot(self, noise=0.0, lag=0, distance=4):
        k = len(self.events) - 1 - lag
        out = self.events[k][0]
        span = self.span(k, distance)
        if not span:
            return
        weights = [128 + model.cp_class(self.events[j][0]["scs"], self.events[j][0]["sym"]) for j in span]
        mean = sum(w * model.wrap(self.events[j][1][2] & model.MASK32, 32) for w, j in zip(weights, span))
        mean /= sum(weights) * 2.0**24
        residual = self.true_cfo - mean + self.rng.gauss(0, noise)
        value = max(-32768, min(32767, int(round(residual * 65536)))) & 0xFFFF
        first = self.events[span[0]][0]["sym"]
        self.act("pil", value, out["sym"], out["slot"], first, out["epoch"])

    def first_path(self, noise=0.0, lag=0):
        out, record = self.events[-1 - lag]
        residual = self.true_time - model.wrap(record[3] & model.MASK32, 32) / 65536.0 + self.rng.gauss(0, noise)
        value = max(-32768, min(32767, int(round(residual * 256)))) & 0xFFFF
        self.act("fpt", value, out["sym"], out["slot"], out["epoch"])

    def event_at(self, sym, back=0):
        """Index of the latest event of a symbol, or of the one before it."""
        hits = [k for k, (out, _) in enumerate(self.events) if out["sym"] == sym]
        return hits[-1 - back]

    def write(self, out_dir):
        case_dir = os.path.join(out_dir, self.name)
        os.makedirs(case_dir, exist_ok=True)
        records = self.loops.rep.delivered
        with open(os.path.join(case_dir, "case.txt"), "w", encoding="ascii") as handle:
            handle.write(f"{BASE} {len(self.script)} {len(self.outputs)} {len(records)} {len(self.checks)}\n")
        with open(os.path.join(case_dir, "script.txt"), "w", encoding="ascii") as handle:
            for anchor, kind, args in self.script:
                values = list(args) + [0] * (8 - len(args))
                handle.write(f"{anchor} {kind} " + " ".join(str(v & model.MASK32) for v in values) + "\n")
        with open(os.path.join(case_dir, "outputs.txt"), "w", encoding="ascii") as handle:
            for kind, value in self.outputs:
                if kind == "N":
                    handle.write(f"0 {value}" + " 0" * 16 + "\n")
                    continue
                nco_valid, nco_word, nco_index = (0, 0, 0) if value["nco"] is None else (1, *value["nco"])
                slip = value["slip"]
                handle.write(
                    f"1 {value['start']} {value['cp']} {value['log2n']} {value['scs']} {value['sym']} "
                    f"{value['slot']} {value['ramp']} {value['cpe']} {value['backoff']} {value['n_prb']} "
                    f"{value['boundary']} {1 if slip else 0} {1 if slip < 0 else 0} "
                    f"{nco_valid} {nco_word} {nco_index} {value['epoch']}\n"
                )
        with open(os.path.join(case_dir, "records.txt"), "w", encoding="ascii") as handle:
            for record in records:
                handle.write(" ".join(str(w & model.MASK32) for w in record) + "\n")
        with open(os.path.join(case_dir, "checks.txt"), "w", encoding="ascii") as handle:
            for afc, tim in self.checks:
                handle.write(f"{afc} {tim}\n")
        slips = sum(1 for kind, v in self.outputs if kind == "E" and v["slip"] > 0)
        inserts = sum(1 for kind, v in self.outputs if kind == "E" and v["slip"] < 0)
        print(
            f"{self.name}: {len(self.script)} commands, {len(self.events)} events, {slips} slips, "
            f"{inserts} inserts, {len(records)} records ({self.loops.rep.dropped} dropped), {len(self.checks)} checks"
        )


def gains(kp, ki):
    return kp | (ki << 8)


def numerology(seed):
    """Both loops run at 30 kHz and N = 512; a boundary changes to 15 kHz and
    N = 256, a later one back to 30 kHz and N = 1024 with a firmware word taking
    effect at the same boundary, then N alone changes."""
    case = Case("numerology", model.LoopsConfig(), seed)
    step = 0x0123_4567
    case.act("cfg", 1, 9, 40, 6, gains(2, 6), gains(2, 7), 3, step)
    case.act("nco", 0x0200_0000)
    case.true_cfo = 0.31
    case.true_time = 1.4
    case.act("place", BASE + 300, 11, 40)
    case.run(1)
    for _ in range(30):
        case.run(1)
        k = len(case.events) - 3
        if k >= 0:
            case.estimate_for(k, noise=0.002)
        if case.events[-1][0]["sym"] == 5:
            case.first_path(noise=0.02)
            case.act("check")

    # run to a boundary, then switch to 15 kHz and N = 256 (rate four times lower)
    while case.events[-1][0]["sym"] != 13:
        case.run(1)
    case.act("check")
    case.act("cfg", 0, 8, 15, 3, gains(2, 6), gains(2, 7), 3, step // 4)
    case.true_cfo *= 2.0
    case.true_time /= 4.0
    case.run(1)
    case.act("check")
    for _ in range(20):
        case.run(1)
        k = len(case.events) - 3
        if k >= 0 and case.events[k][0]["log2n"] == 8:
            case.estimate_for(k, noise=0.002)
        case.act("check")

    # a firmware word waits for the same boundary as a change to 30 kHz, N = 1024
    while case.events[-1][0]["sym"] != 12:
        case.run(1)
    case.act("nco", 0x0100_0000)
    case.run(1)
    case.act("cfg", 1, 10, 60, 9, gains(3, 7), gains(2, 7), 3, step * 2)
    case.true_cfo = case.true_cfo / 2.0 + 0.01
    case.true_time *= 8.0
    case.run(1)
    case.act("check")
    for _ in range(16):
        case.run(1)
        k = len(case.events) - 3
        if case.events[k][0]["log2n"] == 10:
            case.estimate_for(k, noise=0.002)

    # the size alone, 30 kHz N = 1024 to N = 512
    while case.events[-1][0]["sym"] != 13:
        case.run(1)
    case.act("cfg", 1, 9, 40, 9, gains(3, 7), gains(2, 7), 3, step)
    case.true_time /= 2.0
    case.run(3)
    case.act("check")
    case.act("stop")
    return case


def replace(seed):
    """Placements while the timeline runs, between events and while an event is
    computed, tl_stop while an event is computed, renumbering, and a flush."""
    case = Case("replace", model.LoopsConfig(), seed)
    case.act("cfg", 0, 8, 15, 2, gains(2, 6), gains(1, 5), 3, 0x1357_9BDF)
    case.act("nco", 0x0300_0000)
    case.true_cfo = -0.22
    case.true_time = -2.3
    case.act("place", BASE + 250, 12, 100)
    case.run(6)
    for k in range(3, 6):
        case.estimate_for(k - 3)
    case.act("renum", 500)
    case.run(3)

    # a new placement between events replaces the timeline at once
    case.act("place", (case.last_start() + 120) & model.MASK32, 3, 7)
    case.run(4)
    case.estimate_for(len(case.events) - 3)
    case.act("renum", 900)

    # a placement during the computation of the next event drops that event
    case.act("placeat", 10, (case.last_start() + 200) & model.MASK32, 13, 21)
    case.run(5)
    case.estimate_for(len(case.events) - 3)
    case.run(2)

    # tl_stop during the computation of an event
    case.act("stopat", 12)
    case.act("check")
    case.act("nco", 0x0300_1000)
    case.act("place", (case.last_start() + 300) & model.MASK32, 6, 30)
    case.run(12)
    case.act("check")

    # a flush in mid-slot, then a placement
    case.act("flush")
    case.act("place", (case.last_start() + 400) & model.MASK32, 0, 31)
    case.run(16)
    case.act("stop")
    return case


def pilots(seed):
    """Acquisition from one CP estimate, then the frequency loop on pilot CFO
    and the timing loop on first-path timing alone, with their signs checked by
    convergence, slips and inserts, report records under backpressure, and
    forwarded acquisition sums."""
    case = Case("pilots", model.LoopsConfig(), seed)
    case.act("cfg", 1, 8, 20, 4, gains(1, 4), gains(1, 4), 3, 0x0246_8ACE)
    case.act("nco", 0x00AB_CDEF)
    case.true_cfo = 0.137
    case.true_time = 2.6
    case.act("place", BASE + 300, 0, 2)
    case.run(3)
    case.estimate_for(0)
    case.act("check")
    case.act("acq", 0x1234_5678, 0x8765_4321, 0x0FED_CBA9, 16)

    # pilots only from here, the residual shrinks and the slips follow the timing
    for n in range(56):
        case.run(1)
        if n % 3 == 0:
            case.pilot(noise=0.001)
            case.act("check")
        if n % 4 == 1:
            case.first_path(noise=0.01)
            case.act("check")
        if n == 5:
            case.act("ready", 0)
        if n == 49:
            case.act("acq", 5, 6, 7, 2)
            case.act("ready", 1)
    freq = case.loops.freq / 2.0**24
    assert abs(freq - case.true_cfo) < 0.002, freq
    assert abs((case.loops.time - case.true_time * 65536) / 65536) < 0.1

    # a jump of the timing the other way gives inserts
    case.true_time = -1.7
    for n in range(40):
        case.run(1)
        if n % 2 == 0:
            case.first_path(noise=0.01)
        if n % 5 == 0:
            case.pilot()
            case.act("check")
    case.act("stop")
    return case


def fusion(seed):
    """CP estimates, pilot CFO and first-path timing together, each a few symbols
    late, across a step of the frequency and a step of the timing, then inputs for
    symbols that have left the table, which are dropped and counted."""
    case = Case("fusion", model.LoopsConfig(), seed)
    case.act("cfg", 1, 9, 40, 6, gains(2, 6), gains(2, 7), 3, 0x0135_7924)
    case.act("nco", 0x0040_0000)
    case.true_cfo = 0.21
    case.true_time = 1.3
    case.act("place", BASE + 400, 9, 70)
    case.run(3)
    for n in range(84):
        case.run(1)
        if n == 30:
            case.true_cfo += 0.06
        if n == 48:
            case.true_time += 2.0
        case.estimate_for(len(case.events) - 3, noise=0.003)
        if n % 3 == 0:
            case.pilot(noise=0.002, lag=2)
        if n % 7 == 2:
            case.first_path(noise=0.02, lag=4)
            case.act("check")
    freq = case.loops.freq / 2.0**24
    assert abs(freq - case.true_cfo) < 0.01, freq
    assert abs(case.loops.time / 65536.0 - case.true_time) < 0.3, case.loops.time

    # a slot and more behind the latest event, and a slot never announced
    old, _ = case.events[-30]
    case.act("est", old["sym"], old["slot"], 0, 0x0100, 1, old["epoch"])
    case.act("pil", 0x0100, old["sym"], old["slot"], 0, old["epoch"])
    case.act("fpt", 0x0100, old["sym"], (old["slot"] + 40) & 0xFFFF, old["epoch"])
    case.act("check")
    while case.events[-1][0]["sym"] != 13:
        case.run(1)
    assert case.loops.drops == [1, 1, 1], case.loops.drops
    case.run(2)
    case.act("stop")
    return case


def n4096(seed):
    """N = 4096 with both loops, a backoff and a timing offset, so the ramp and the
    window phase use the largest conversion shift."""
    case = Case("n4096", model.LoopsConfig(), seed)
    case.act("cfg", 1, 12, 100, 40, gains(2, 6), gains(1, 6), 3, 0x0011_2233)
    case.act("nco", 0x0000_8000)
    case.true_cfo = -0.17
    case.true_time = 3.4
    case.act("place", BASE + 500, 12, 8)
    case.run(2)
    for n in range(18):
        case.run(1)
        case.estimate_for(len(case.events) - 2, noise=0.002)
        if n % 4 == 1:
            case.first_path(noise=0.01, lag=1)
            case.pilot(noise=0.001, lag=1)
            case.act("check")
    case.act("stop")
    return case


def step_trs(seed, scs):
    """TRS in symbols 4 and 8 while the acquisition steps F between the events of
    symbols 5 and 6, then pilot CFO pairs over spans with and without long cyclic
    prefixes, one pair whose earlier symbol has no record and one that is not ordered."""
    case = Case(f"step_trs_{15 * (2 - scs)}k", model.LoopsConfig(), seed)
    case.act("cfg", scs, 8, 20, 4, gains(3, 7), gains(31, 31), 1, 0)
    case.act("nco", 0x0010_0000)
    case.true_cfo = 0.2
    case.act("place", BASE + 200, 0, 10)
    case.run(1)
    while case.events[-1][0]["sym"] != 5:
        case.run(1)
    case.estimate_for(case.event_at(3))
    case.run(4)

    # pages 4 and 8, corrected by F0 for symbols 4 and 5 and by the acquired F for 6 and 7
    case.pilot(lag=1, distance=4)
    freq = case.loops.freq / 2.0**24
    assert abs(freq - case.true_cfo) < 0.001, freq

    # the frequency moves, and the integrator makes F change from symbol to symbol
    case.true_cfo = 0.23
    for pair in ((0, 5), (5, 9), (4, 8), (8, 12)):
        while case.events[-1][0]["sym"] != pair[1] + 1:
            case.run(1)
        case.pilot(lag=1, distance=pair[1] - pair[0])
        case.act("check")
    freq = case.loops.freq / 2.0**24
    assert abs(freq - case.true_cfo) < 0.015, freq

    # a placement at symbol 3 leaves symbol 2 without a record, and a pair must be ordered
    while case.events[-1][0]["sym"] != 13:
        case.run(1)
    case.act("place", (case.last_start() + 150) & model.MASK32, 3, 20)
    case.run(5)
    out = case.events[-1][0]
    case.act("pil", 0x0080, 6, out["slot"], 2, out["epoch"])
    case.act("pil", 0x0080, 6, out["slot"], 6, out["epoch"])
    case.act("check")
    while case.events[-1][0]["sym"] != 13:
        case.run(1)
    assert case.loops.drops == [0, 2, 0], case.loops.drops
    case.run(2)
    case.act("stop")
    return case


def replace_late(seed):
    """The timeline is placed again at (slot 3, symbol 6) while it runs, and the CP
    estimate of the old (3, 6) arrives after the new record of that symbol, followed
    by pilot and first-path inputs of the old placement."""
    case = Case("replace_late", model.LoopsConfig(), seed)
    case.act("cfg", 1, 12, 100, 0, gains(3, 7), gains(1, 5), 3, 0)
    case.act("nco", 0x0001_0000)
    case.true_cfo = 0.05
    case.true_time = 0.0
    case.act("place", BASE + 1000, 0, 3)
    case.run(1)
    while case.events[-1][0]["sym"] != 6:
        case.run(1)
    case.estimate_for(case.event_at(3))
    case.estimate_for(case.event_at(4))
    old, _ = case.events[-1]
    assert old["slot"] == 3

    # the same symbol placed 8 samples later, which the signal follows
    case.act("place", (old["start"] + 8) & model.MASK32, 6, 3)
    case.true_time = 0.0
    case.run(1)
    new, _ = case.events[-1]
    assert new["epoch"] != old["epoch"] and (new["slot"], new["sym"]) == (3, 6)
    case.act("est", 6, 3, 8, 0, 1, old["epoch"])
    case.act("check")
    assert case.loops.time == 0, case.loops.time
    case.run(3)
    case.act("pil", 0x0400, 8, 3, 6, old["epoch"])
    case.act("fpt", 0x0400, 8, 3, old["epoch"])
    case.act("check")
    assert case.loops.time == 0 and case.loops.slips == 0 and case.loops.inserts == 0

    # inputs of the new placement are used
    for _ in range(5):
        case.run(1)
        case.estimate_for(len(case.events) - 2)
    case.first_path(lag=1)
    case.act("check")
    assert case.loops.slips == 0 and case.loops.inserts == 0
    assert abs(case.loops.time / 65536.0) < 0.5, case.loops.time
    assert case.loops.drops == [1, 1, 1], case.loops.drops
    case.run(1)
    case.act("stop")
    return case


def lead(seed):
    """Placements that wait for their lead points, p - (N + cp): one far ahead replaced by
    a nearer one, which is replaced in turn while it waits, with inputs of the old placement
    served during the wait; then a stop while a placement waits, a firmware word taken at
    once because the timeline stopped, and a placement of symbol 0 at 15 kHz."""
    case = Case("lead", model.LoopsConfig(), seed)
    case.act("cfg", 1, 8, 20, 4, gains(2, 6), gains(2, 7), 3, 0x0135_7924)
    case.act("nco", 0x0040_0000)
    case.true_cfo = 0.12
    case.true_time = 0.8
    case.act("place", BASE + 300, 0, 1)
    case.run(6)
    for k in range(3):
        case.estimate_for(k)

    # half the index range ahead, then 4,000 samples, then 900 samples after the last start
    start = case.last_start()
    case.act("place", (start + 0x7000_0000) & model.MASK32, 4, 9)
    case.act("running", 1)
    case.act("idle", 300)
    case.act("place", (start + 4000) & model.MASK32, 4, 9)
    case.act("idle", 300)
    case.act("place", (start + 900) & model.MASK32, 2, 10)
    case.estimate_for(4)
    case.act("est", *case.late_args(5))
    case.run(2)
    for n in range(24):
        case.run(1)
        case.estimate_for(len(case.events) - 3, noise=0.002)
        if n % 5 == 1:
            case.first_path(noise=0.01, lag=2)
            case.act("check")
    assert case.loops.late == 1 and case.loops.drops[0] == 1, (case.loops.late, case.loops.drops)
    while case.events[-1][0]["sym"] != 13:
        case.run(1)

    # stopped while it waits: the timeline stops and nothing of it is announced after its lead point
    case.act("place", (case.last_start() + 2000) & model.MASK32, 7, 40)
    case.act("running", 1)
    case.act("idle", 200)
    case.act("stop")
    case.act("running", 0)
    case.act("idle", 4000)
    case.act("nco", 0x0041_0000)

    # 15 kHz, N = 512, symbol 0 with its longer cyclic prefix
    case.act("cfg", 0, 9, 40, 6, gains(2, 6), gains(2, 7), 3, 0x0246_8ACE)
    case.act("place", (case.last_start() + 6000) & model.MASK32, 0, 60)
    case.run(16)
    case.act("stop")
    return case


def late_queue(seed):
    """Late estimates and a third real estimate while the estimate queue is full: the first
    two real estimates enter it while an event is computed, the late ones are discarded
    whatever the room and counted in word 7 bits 31:24, the third real one is discarded and
    counted in bits 7:0, and nothing stalls."""
    case = Case("late_queue", model.LoopsConfig(), seed)
    case.act("cfg", 1, 8, 20, 4, gains(2, 6), gains(2, 7), 3, 0x0011_2233)
    case.act("nco", 0x0020_0000)
    case.true_cfo = -0.08
    case.true_time = 1.6
    case.act("place", BASE + 300, 9, 3)
    case.run(5)
    for k in range(3):
        case.estimate_for(k)

    # a late estimate while the queue is empty, two real ones, two late ones, then a real one
    case.burst([
        case.late_args(1),
        case.estimate_args(2, noise=0.002),
        case.estimate_args(3, noise=0.002),
        case.late_args(3),
        case.late_args(2),
        case.estimate_args(4, noise=0.002),
    ])
    assert case.loops.late == 3 and case.loops.drops == [1, 0, 0], (case.loops.late, case.loops.drops)
    for _ in range(6):
        case.run(1)
        case.estimate_for(len(case.events) - 3, noise=0.002)
    case.act("check")
    while case.events[-1][0]["sym"] != 13:
        case.run(1)

    # the counts run on through the placement, so the next record holds both bursts
    case.run(2)
    case.burst([case.estimate_args(len(case.events) - 3), case.late_args(len(case.events) - 2)])
    case.run(3)
    case.act("check")
    while case.events[-1][0]["sym"] != 13:
        case.run(1)
    case.run(1)
    case.act("stop")
    return case


CASES = {
    "numerology": numerology,
    "replace": replace,
    "pilots": pilots,
    "fusion": fusion,
    "n4096": n4096,
    "step_trs_30k": lambda seed: step_trs(seed, 1),
    "step_trs_15k": lambda seed: step_trs(seed, 0),
    "replace_late": replace_late,
    "lead": lead,
    "late_queue": late_queue,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("cases", nargs="*", default=sorted(CASES))
    args = parser.parse_args()
    for offset, name in enumerate(args.cases):
        CASES[name](args.seed * 100 + offset).write(args.out)


if __name__ == "__main__":
    main()
