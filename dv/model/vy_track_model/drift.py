"""Gaussian TLC channel whose states drift down with retention, higher states more."""

import numpy as np

from vy_model import channel
from vy_model.channel import GRAY_INV, OFFSET_UNIT, PAGE_BIT, PAGE_REFS, STATES

DRIFT = 0.02


class DriftingTlcChannel(channel.TlcChannel):
    """State s sits at s - r * drift * s / 7 after r retention steps. Every cell keeps
    its own noise sample over retention, so successive reads see the same cells."""

    def __init__(self, snr_db, page="lower", drift=DRIFT):
        super().__init__(snr_db, page)
        self.drift = drift

    def program(self, rng, bits):
        """States and noise samples of cells written with codeword bits in this page."""
        bits = np.asarray(bits, dtype=np.uint8)
        others = rng.integers(0, 2, size=bits.shape + (3,), dtype=np.uint8)
        others[..., PAGE_BIT[self.page]] = bits
        gray = (others << np.arange(3, dtype=np.uint8)).sum(axis=-1)
        return GRAY_INV[gray], rng.standard_normal(bits.shape)

    def voltage(self, states, noise, retention):
        scale = 1.0 - retention * self.drift / (STATES - 1)
        return states * scale + self.sigma * noise

    def errors(self, voltage, bits, offset):
        return int(np.count_nonzero(self.strobe(voltage, offset) != bits))

    def best_offsets(self, voltage, bits, span=64):
        """Offsets of fewest errors over whole units, and that error count."""
        offsets = np.arange(-span, span + 1)
        refs = np.array(PAGE_REFS[self.page]) + offsets[:, None] * OFFSET_UNIT
        above = (voltage[None, :, None] > refs[:, None, :]).sum(axis=-1)
        errors = np.count_nonzero((above & 1) != bits, axis=1)
        return offsets[errors == errors.min()], int(errors.min())

    def errors_per_reference(self, voltage, bits, span=64, passes=2):
        """Fewest errors with every reference at its own offset, by coordinate search."""
        refs = np.array(PAGE_REFS[self.page])
        shifts = np.zeros(len(refs))
        offsets = np.arange(-span, span + 1)
        for _ in range(passes):
            for j in range(len(refs)):
                others = np.delete(refs + shifts * OFFSET_UNIT, j)
                fixed = (voltage[:, None] > others).sum(axis=-1)
                moved = voltage[None, :] > refs[j] + offsets[:, None] * OFFSET_UNIT
                errors = np.count_nonzero(((fixed + moved) & 1) != bits, axis=1)
                shifts[j] = offsets[np.argmin(errors)]
        return self._errors_at(voltage, bits, refs + shifts * OFFSET_UNIT)

    @staticmethod
    def _errors_at(voltage, bits, refs):
        above = (voltage[..., None] > refs).sum(axis=-1)
        return int(np.count_nonzero((above & 1) != bits))
