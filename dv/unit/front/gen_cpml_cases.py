#!/usr/bin/env python3
"""Write the fi_cpml unit-test cases: a sample-vector stream, the timeline
events and the estimates expected from the bit-true model."""

import argparse
import os
import random

import numpy as np

import crb_sweep
import front_model as model

# name: scs, log2n, first symbol, symbols, window, snr, acq log2 (-1 none), late, pre
CASES = {
    "n256_30k": (1, 8, 12, 16, 12, 12.0, -1, False, 200),
    "n256_15k": (0, 8, 5, 16, 20, 20.0, 3, False, 200),
    "n256_low": (1, 8, 0, 10, 8, 0.0, 2, False, 200),
    "n256_known": (0, 8, 6, 6, 0, 6.0, -1, False, 200),
    "n256_late": (1, 8, 2, 6, 10, 15.0, 1, True, 20),
    "n4096_30k": (1, 12, 13, 3, 63, 15.0, -1, False, 400),
    "n256_flush": (1, 8, 3, 14, 8, 15.0, 3, False, 200),
    "n256_drift": (0, 8, 1, 26, 6, 25.0, -1, False, 200),
}

# cramer-rao points on the rtl, at the level and cfo range of crb_sweep.py. They are kept out
# of CASES and written last because a case's seed follows its position in the list.
CRB_CASES = {
    "n256_crb0": (1, 8, 1, 300, 0, 0.0, -1, False, 200),
    "n256_crb10": (1, 8, 1, 300, 0, 10.0, -1, False, 200),
}

# Placements, each given by its first event (the old timeline keeps the symbols before it), the
# old symbol whose start the go follows, the go delay and the start of the placed timeline in
# vectors from that symbol's start, and the number of placed symbols that have passed by the
# time the unit takes them.
#
# n256_place: the go comes 7 vectors into the cp of symbol 3, once symbol 4 is announced, and
# the placed timeline starts 9 vectors into that cp, so its second event follows while the
# first two still wait.
# n256_place_past: the go comes 12 vectors after the start of symbol 7, with the placed timeline
# 600 vectors in the past. Four late tickets follow the estimate of symbol 7 while it is on its
# way, and the placed symbols after them get estimates.
PLACE_CASES = {
    "n256_place": (1, 8, 2, 12, 8, 15.0, -1, False, 200),
    "n256_place_past": (1, 8, 2, 16, 8, 15.0, -1, False, 200),
}
# first placed event, go reference symbol, go delay, placed start, late placed symbols
PLACE_SETUP = {
    "n256_place": (5, 3, 7, 9, 3),
    "n256_place_past": (8, 7, 12, -600, 4),
}

# the flush case stops in the middle of this symbol's second half and resumes three symbols later
FLUSH_SYMBOL = 6
RESUME_AFTER = 3

# the drift case: the signal moves one sample later at these symbols and one earlier at the
# negative ones, and the timing loop slips or inserts one symbol after it moved
DRIFT_STEPS = {3: 1, 7: 1, 11: 1, 15: 1, 19: -1, 22: -1}


def write_case(out_dir, name, seed):
    bound_check = name in CRB_CASES
    placed = name in PLACE_CASES
    table = CRB_CASES if bound_check else PLACE_CASES if placed else CASES
    scs, log2n, first_sym, nsym, win, snr, acq_len, late, pre = table[name]
    rng = np.random.default_rng(seed)
    prng = random.Random(seed)
    if bound_check:
        cfo = prng.uniform(-crb_sweep.CFO_SPAN, crb_sweep.CFO_SPAN)
        delay = 0
        level = crb_sweep.LEVEL
    else:
        cfo = prng.uniform(-0.49, 0.49)
        delay = prng.randint(-4, 4) if win >= 4 else 0
        level = prng.uniform(-18.0, -8.0)
    gate = 0xE666 if snr > 5 else 0x4000
    slips = [0] * nsym
    if name == "n256_drift":
        delay = 0
        delays = []
        for l in range(nsym):
            delay += DRIFT_STEPS.get(l, 0)
            delays.append(delay)
        net = 0
        for l in range(1, nsym):
            if delays[l - 1] - net >= 1:
                slips[l] = 1
            elif delays[l - 1] - net <= -1:
                slips[l] = -1
            net += slips[l]
        re, im, starts = model.ofdm_stream_drift(rng, scs, log2n, first_sym, delays, snr, cfo, level, pre, slips)
    else:
        re, im, starts = model.ofdm_stream(rng, scs, log2n, first_sym, nsym, snr, cfo, delay, level, pre)
    flush_at = -1
    resume = 0
    if name == "n256_flush":
        flush_start, flush_cp, _ = starts[FLUSH_SYMBOL]
        flush_at = flush_start + (1 << log2n) + flush_cp // 2
        resume = FLUSH_SYMBOL + RESUME_AFTER
    place = -1
    go_at = -1
    late_events = set()
    epochs = [0] * len(starts)
    if placed:
        # the old timeline ends at the symbol before place, the placed one follows in epoch 1
        place, go_ref, go_delay, offset, late_placed = PLACE_SETUP[name]
        go_at = starts[go_ref][0] + go_delay
        shift = starts[go_ref][0] + offset - starts[place][0]
        starts = starts[:place] + [(start + shift, cp, sym) for start, cp, sym in starts[place:-1]]
        late_events = set(range(place, place + late_placed))
        if name != "n256_place":
            epochs = [0] * place + [1] * (len(starts) - place)
    base = (0xFFFFFFFF - prng.randint(0, 3 * len(re) // 2)) & 0xFFFFFFFF
    nvec = re.shape[0]

    vectors = {}
    lines = []
    for k in range(nvec):
        words = []
        ants = []
        for a in range(model.NANT):
            ants.append((int(re[k, a]), int(im[k, a])))
            words.append(((int(im[k, a]) & 0xFFFF) << 16) | (int(re[k, a]) & 0xFFFF))
        vectors[k] = ants
        lines.append("".join(f"{w:08x}" for w in reversed(words)))

    cpml = model.Cpml(gate=gate, acq_log2n=None if acq_len < 0 else acq_len)
    slot = prng.randint(0, 65535)
    events = []
    expect = []
    acqs = []
    bounds = []
    for index, (start, cp, sym) in enumerate(starts):
        if sym == 0 and index > 0:
            slot = (slot + 1) & 0xFFFF
        is_late = (late and index == 0) or index in late_events
        events.append(((base + start) & 0xFFFFFFFF, cp, log2n, scs, sym, slot, slips[index], epochs[index]))
        if flush_at >= 0 and FLUSH_SYMBOL <= index < resume:
            continue
        if flush_at >= 0 and index == resume:
            cpml = model.Cpml(gate=gate)
        fields, acq = cpml.estimate(vectors, start, cp, log2n, win, late=is_late, slip=slips[index])
        time, cfo_est, metric, gated, drift, sco = fields
        expect.append((sym, slot, time & 0xFF, cfo_est, metric, gated, drift & 3, sco & 0xFFFF))
        bounds.append(crb_sweep.crb(snr, model.NANT * cp))
        if acq is not None:
            acqs.append((acq[0] & 0xFFFFFFFF, acq[1] & 0xFFFFFFFF, acq[2] & 0xFFFFFFFF, acq[3]))

    case_dir = os.path.join(out_dir, name)
    os.makedirs(case_dir, exist_ok=True)
    with open(os.path.join(case_dir, "case.txt"), "w", encoding="ascii") as handle:
        handle.write(
            f"{base} {win} {gate} {acq_len} {nvec} {len(events)} {len(acqs)} {1 if late else 0} "
            f"{len(expect)} {flush_at} {resume} {1 if bound_check else 0} {place} "
            f"{(base + go_at) & 0xFFFFFFFF if go_at >= 0 else 0}\n"
        )
    if bound_check:
        with open(os.path.join(case_dir, "crb.txt"), "w", encoding="ascii") as handle:
            handle.write(f"{cfo:.12e} {sum(bounds) / len(bounds):.12e}\n")
    with open(os.path.join(case_dir, "vectors.hex"), "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(os.path.join(case_dir, "events.txt"), "w", encoding="ascii") as handle:
        for event in events:
            handle.write(" ".join(str(v) for v in event) + "\n")
    with open(os.path.join(case_dir, "expect.txt"), "w", encoding="ascii") as handle:
        for row in expect:
            handle.write(" ".join(str(v) for v in row) + "\n")
    with open(os.path.join(case_dir, "acq.txt"), "w", encoding="ascii") as handle:
        for row in acqs:
            handle.write(" ".join(str(v) for v in row) + "\n")
    gated = sum(row[5] for row in expect)
    extra = ""
    if name == "n256_drift":
        moved = sum(1 for v in slips if v > 0), sum(1 for v in slips if v < 0)
        extra = f", {moved[0]} slips, {moved[1]} inserts, final sco {model.wrap(expect[-1][7], 16)}"
    if flush_at >= 0:
        extra = f", flush at vector {flush_at}, {len(expect)} estimates"
    if placed:
        extra = f", placed at event {place}, {len(late_events)} late"
    print(
        f"{name}: {len(events)} symbols, {gated} gated, cfo {cfo:+.4f}, delay {delay}, "
        f"level {level:.1f} dBFS{extra}"
    )


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("cases", nargs="*", default=sorted(CASES) + sorted(CRB_CASES) + sorted(PLACE_CASES))
    args = parser.parse_args()
    for offset, name in enumerate(args.cases):
        write_case(args.out, name, args.seed * 1000 + offset)


if __name__ == "__main__":
    main()
