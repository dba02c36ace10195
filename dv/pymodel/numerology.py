"""Sample rates, cyclic prefixes and symbol positions of one carrier."""

from dataclasses import dataclass

SYMBOLS_PER_SLOT = 14


@dataclass
class Numerology:
    fft_log2: int = 10
    scs: int = 1  # 0: 15 kHz, 1: 30 kHz
    n_prb: int = 68

    @property
    def n_fft(self):
        return 1 << self.fft_log2

    @property
    def scs_hz(self):
        return 30e3 if self.scs else 15e3

    @property
    def fs(self):
        return self.n_fft * self.scs_hz

    @property
    def n_sc(self):
        return 12 * self.n_prb

    def cp_units(self, sym):
        """CP length in units of N / 128."""
        if sym == 0:
            return 11 if self.scs else 10
        if sym == 7 and not self.scs:
            return 10
        return 9

    def cp(self, sym):
        return self.cp_units(sym) * self.n_fft // 128

    def sym_len(self, sym):
        return self.n_fft + self.cp(sym)

    @property
    def slot_len(self):
        return sum(self.sym_len(s) for s in range(SYMBOLS_PER_SLOT))

    def sym_start(self, sym):
        """First CP sample of a symbol, relative to the slot."""
        return sum(self.sym_len(s) for s in range(sym))

    def useful_start(self, sym):
        return self.sym_start(sym) + self.cp(sym)

    def bin_of(self, address):
        """FFT bin of a carrier subcarrier (page address)."""
        return address - 6 * self.n_prb

    def symbol_duration(self):
        return self.slot_len / SYMBOLS_PER_SLOT / self.fs
