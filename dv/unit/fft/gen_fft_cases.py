#!/usr/bin/env python3
"""Writes the stimulus and expected pages of the fi_fft unit test."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fft_model  # noqa: E402

SEED = 20240611
FULL = 32767

# segment modes
MODE_NORMAL = 0
MODE_ARB = 1
MODE_HOLD = 2

# actions after a segment
ACT_NONE = 0
ACT_FLUSH = 1
ACT_RESET = 2
ACT_FLUSH_WAIT = 3

# backoff vectors of the last symbol sent before a flush that finds its page waiting
WAIT_CUT = 10

# sample pacing
GAP_RANDOM = 0
GAP_FAST = 1
GAP_REAL = 2

# clip reports per symbol, and the lag of a report behind its vector in fi_ingress
CLIPS_MAX = 3
CLIP_LAG_INGRESS = 2

KINDS = ["ofdm12", "tone", "uniform", "corner", "zero", "ofdm24", "signs", "ofdm0"]


def cp_length(log2, sym, scs):
    n_fft = 1 << log2
    if sym == 0 and scs == 1:
        c = 11
    elif scs == 0 and sym in (0, 7):
        c = 10
    else:
        c = 9
    return c * n_fft // 128


def window_samples(rng, kind, log2, n_prb):
    n_fft = 1 << log2
    out = np.zeros((4, n_fft, 2), dtype=np.int64)
    for ant in range(4):
        if kind.startswith("ofdm"):
            level = {"ofdm12": -12.0, "ofdm24": -24.0, "ofdm0": -6.0}[kind]
            n_sc = 12 * n_prb
            spectrum = np.zeros(n_fft, dtype=complex)
            bins = np.arange(n_sc) - 6 * n_prb
            qam = (rng.integers(0, 16, n_sc) * 2 - 15) + 1j * (rng.integers(0, 16, n_sc) * 2 - 15)
            spectrum[bins % n_fft] = qam / np.sqrt(170.0)
            x = np.fft.ifft(spectrum) * n_fft / np.sqrt(n_sc) * FULL * 10 ** (level / 20)
        elif kind == "tone":
            k = int(rng.integers(-n_fft // 4, n_fft // 4))
            x = FULL * np.exp(2j * np.pi * (k * np.arange(n_fft) / n_fft + rng.uniform()))
        elif kind == "uniform":
            x = rng.integers(-32768, 32768, n_fft) + 1j * rng.integers(-32768, 32768, n_fft)
        elif kind == "corner":
            x = np.full(n_fft, -32768 - 32768j) if ant % 2 == 0 else np.full(n_fft, 32767 + 32767j)
        elif kind == "signs":
            k = int(rng.integers(0, n_fft))
            angle = 2 * np.pi * k * np.arange(n_fft) / n_fft + rng.uniform(0, 2 * np.pi)
            x = np.where(np.cos(angle) >= 0, 32767, -32768) + 1j * np.where(np.sin(angle) >= 0, 32767, -32768)
        else:
            x = np.zeros(n_fft, dtype=complex)
        out[ant, :, 0] = np.clip(np.round(x.real), -32768, 32767)
        out[ant, :, 1] = np.clip(np.round(x.imag), -32768, 32767)
    return out


def pack(vector):
    """vector: (4, 2) ints -> 128-bit hex, antenna a at [32a+31:32a], I low."""
    value = 0
    for ant in range(4):
        value |= (int(vector[ant, 0]) & 0xFFFF) << (32 * ant)
        value |= (int(vector[ant, 1]) & 0xFFFF) << (32 * ant + 16)
    return "%032x" % value


class Case:
    def __init__(self, out_dir):
        self.out_dir = out_dir
        self.rng = np.random.default_rng(SEED)
        self.samples = []
        self.words = []
        self.segments = []
        self.symbols = []
        self.index = 1000
        self.slot = 100
        self.carry = []

    def junk(self, count):
        vectors = self.rng.integers(-6000, 6000, (count, 4, 2))
        self.samples.extend(pack(v) for v in vectors)

    def segment(self, log2, kinds, mode=MODE_NORMAL, gap=GAP_RANDOM, action=ACT_NONE, action_symbol=-1,
                late_first=False, scs=1, first_sym=0, clip=False, backoff_max=None, place=-1, backoff_min=0,
                tail_clips=False):
        n_fft = 1 << log2
        seg_id = len(self.segments)
        lead = 6
        first_index = self.index
        sample_offset = len(self.samples)
        # vectors cut off by the flush of the last segment come first
        self.samples.extend(self.carry)
        carried = len(self.carry)
        self.carry = []
        self.junk(lead)
        start = first_index + carried + lead
        sym = first_sym
        slot = self.slot
        self.slot += 3
        ids = []
        action_index = -1
        for number, kind in enumerate(kinds):
            cp = cp_length(log2, sym, scs)
            limit = cp // 2 if backoff_max is None else min(backoff_max, cp)
            backoff = int(self.rng.integers(backoff_min, limit + 1))
            n_max = min(273, n_fft // 12)
            n_prb = n_max if (number == 0 or kind == "ofdm12") else int(self.rng.integers(1, n_max + 1))
            ramp = int(self.rng.integers(0, 1 << 20))
            cpe = int(self.rng.integers(0, 1 << 16))
            window = start + cp - backoff
            data = window_samples(self.rng, kind, log2, n_prb)
            # cp region and the tail of the symbol period
            head = window - start
            self.junk(head)
            self.samples.extend(pack(data[:, n, :]) for n in range(n_fft))
            self.junk(backoff)
            words, exps, _ = fft_model.symbol_page(data, log2, n_prb, ramp, cpe)
            word_offset = len(self.words)
            for address in range(12 * n_prb):
                self.words.append(pack(words[:, address, :]))
            clips = []
            if clip:
                flags_a = int(self.rng.integers(1, 16))
                flags_b = int(self.rng.integers(1, 16))
                clips = [(start + 1, flags_a), (window + n_fft // 2, flags_b)]
            if tail_clips:
                # one antenna each in the cp, after the window and at the last vector of the symbol
                ants = self.rng.permutation(4)[:3]
                last = start + cp + n_fft - 1
                clips = [(start + 1, 1 << int(ants[0])), (window + n_fft, 1 << int(ants[1])),
                         (last, 1 << int(ants[2]))]
            if number == action_symbol:
                action_index = window + n_fft // 3
                if action == ACT_FLUSH_WAIT:
                    # the page is written after 8 backoff vectors at the real rate of N = 256
                    assert gap == GAP_REAL and log2 == 8 and backoff > WAIT_CUT
                    assert number == len(kinds) - 1
                    action_index = window + n_fft + WAIT_CUT
            ids.append(len(self.symbols))
            self.symbols.append(dict(
                seg=seg_id, log2=log2, scs=scs, cp=cp, backoff=backoff, n_prb=n_prb, ramp=ramp, cpe=cpe,
                slot=slot, sym=sym, start=start, exps=exps, word_offset=word_offset, clips=clips, kind=kind,
                late=int(late_first and number == 0), samples=data))
            start += cp + n_fft
            sym += 1
            if sym == 14:
                sym = 0
                slot += 1
        tail = 8
        self.junk(tail)
        count = start + tail - first_index
        if action_index >= 0:
            count = action_index - first_index
        self.segments.append(dict(first=first_index, count=count, offset=sample_offset, mode=mode,
                                  action=action, gap=gap, place=place,
                                  lag=CLIP_LAG_INGRESS if tail_clips else 0))
        self.index = first_index + count
        # samples past a cut are dropped, or sent after the flush
        if action == ACT_FLUSH_WAIT:
            self.carry = self.samples[sample_offset + count:]
        del self.samples[sample_offset + count:]
        return ids

    def write(self):
        os.makedirs(self.out_dir, exist_ok=True)
        with open(os.path.join(self.out_dir, "samples.hex"), "w") as handle:
            handle.write("\n".join(self.samples) + "\n")
        with open(os.path.join(self.out_dir, "words.hex"), "w") as handle:
            handle.write("\n".join(self.words) + "\n")
        with open(os.path.join(self.out_dir, "segments.txt"), "w") as handle:
            handle.write("%d\n" % len(self.segments))
            for seg in self.segments:
                handle.write("%d %d %d %d %d %d %d %d\n" % (seg["first"], seg["count"], seg["offset"], seg["mode"],
                                                            seg["action"], seg["gap"], seg["place"], seg["lag"]))
        with open(os.path.join(self.out_dir, "symbols.txt"), "w") as handle:
            handle.write("%d\n" % len(self.symbols))
            for sym in self.symbols:
                clips = sym["clips"] + [(0, 0)] * (CLIPS_MAX - len(sym["clips"]))
                handle.write("%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n" % (
                    sym["seg"], sym["log2"], sym["scs"], sym["cp"], sym["backoff"], sym["n_prb"], sym["ramp"],
                    sym["cpe"], sym["slot"], sym["sym"], sym["start"] & 0xFFFFFFFF,
                    sym["exps"][0] & 63, sym["exps"][1] & 63, sym["exps"][2] & 63, sym["exps"][3] & 63,
                    sym["word_offset"], len(sym["clips"]), clips[0][0], clips[0][1], clips[1][0], clips[1][1],
                    clips[2][0], clips[2][1], sym["late"]))
        # samples of each window for the accuracy check
        np.savez_compressed(os.path.join(self.out_dir, "windows.npz"),
                            **{"s%d" % i: s["samples"] for i, s in enumerate(self.symbols)})
        with open(os.path.join(self.out_dir, "kinds.txt"), "w") as handle:
            for i, sym in enumerate(self.symbols):
                handle.write("%d %s %d %d %d %d\n" % (i, sym["kind"], sym["log2"], sym["n_prb"], sym["ramp"],
                                                     sym["cpe"]))


def main():
    out_dir = sys.argv[1] if len(sys.argv) > 1 else "build/fft/cases"
    case = Case(out_dir)
    # every size, every input kind at 256 points
    case.segment(8, KINDS, clip=True)
    case.segment(9, ["ofdm12", "tone", "uniform", "ofdm24"])
    case.segment(10, ["ofdm12", "uniform", "signs", "tone"])
    case.segment(11, ["ofdm12", "tone", "ofdm24"], scs=0, first_sym=6)
    case.segment(12, ["ofdm12", "tone", "ofdm24"], gap=GAP_FAST)
    # size change with windows queued behind the drain, and pages held, so the
    # last windows find no free page
    case.segment(8, ["ofdm12"] * 21, mode=MODE_HOLD, backoff_max=2)
    # two readers on one page, a third on another
    case.segment(8, ["ofdm12"] * 6, mode=MODE_ARB)
    # late first event, then a flush inside a window
    case.segment(8, ["ofdm12", "tone", "uniform", "ofdm12"], late_first=True, action=ACT_FLUSH, action_symbol=3)
    case.segment(10, ["ofdm12", "ofdm12", "ofdm12"], action=ACT_RESET, action_symbol=2)
    # first event in the first cycle after reset, clip reports
    case.segment(8, ["ofdm12", "tone", "ofdm24"], clip=True)
    case.segment(12, ["ofdm12"], gap=GAP_FAST)
    # a placement whose first event comes 7 samples into the cp of a symbol while the
    # next one is announced, so three events wait
    case.segment(8, ["signs"] * 5, backoff_max=2, place=2)
    # the real sample rate of N = 256, where the page is written before the backoff samples arrive,
    # with clip reports after the window and at the last vector, as late as fi_ingress sends them
    case.segment(8, ["ofdm12"] * 3, gap=GAP_REAL, backoff_min=12, backoff_max=16, tail_clips=True)
    # a flush while the page of the last symbol waits for its backoff vectors, which arrive after
    # the flush, and then symbols announced after it
    case.segment(8, ["ofdm12", "uniform"], gap=GAP_REAL, backoff_min=12, backoff_max=16, tail_clips=True,
                 action=ACT_FLUSH_WAIT, action_symbol=1)
    case.segment(8, ["ofdm12"] * 3, gap=GAP_REAL, backoff_min=12, backoff_max=16, tail_clips=True)
    case.write()
    print("cases: %d segments, %d symbols, %d vectors, %d words" % (
        len(case.segments), len(case.symbols), len(case.samples), len(case.words)))


if __name__ == "__main__":
    main()
