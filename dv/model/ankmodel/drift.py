"""Drifting stream phases, pilot tones and the packets that carry them."""

from dataclasses import dataclass

import numpy as np

from .consts import pam_levels
from .floating import column_scale, sqrd

H_SCALE = 2048.0
TONES = 1024
SYMBOLS = 16
PILOTS = 16
STEP_LIMIT = np.deg2rad(0.5)


def port(values):
    return np.clip(np.round(values), -32768, 32767)


def pilot_tones(tones=TONES, pilots=PILOTS):
    """Evenly spaced pilot tones, the same in every symbol: 32, 96, ... 992 for 16 of 1,024."""
    pilots = min(pilots, tones)
    if pilots == 0:
        return np.zeros(0, dtype=int)
    spacing = tones // pilots
    return spacing // 2 + spacing * np.arange(pilots)


# Phase tracks, radians by [symbol][stream]

def random_steps(rng, nstreams, limit=STEP_LIMIT):
    return rng.uniform(-limit, limit, nstreams)


def ramp(steps, symbols=SYMBOLS):
    return np.arange(symbols)[:, None] * np.asarray(steps, dtype=float)[None, :]


def constant(offsets, symbols=SYMBOLS):
    return np.tile(np.asarray(offsets, dtype=float), (symbols, 1))


def jump(offsets, at, symbols=SYMBOLS):
    """Phase 0 up to symbol at, then offsets to the end of the packet."""
    phase = constant(offsets, symbols)
    phase[:at] = 0.0
    return phase


def wander(rng, sigma, nstreams, symbols=SYMBOLS):
    """Random walk from phase 0 with steps of deviation sigma, to add to a ramp."""
    walk = np.cumsum(rng.normal(0.0, sigma, (symbols, nstreams)), axis=0)
    walk[0] = 0.0
    return walk


@dataclass
class Packet:
    h: np.ndarray
    x: np.ndarray
    noise: np.ndarray
    idx: np.ndarray
    pilot: np.ndarray
    values: np.ndarray
    phase: np.ndarray
    qam: list
    nstreams: int
    n0: float
    amp: float

    @property
    def symbols(self):
        return self.x.shape[0]

    @property
    def tones(self):
        return self.x.shape[1]

    def received(self, phase=None):
        """Port values of y by [symbol][tone][antenna], with column k of H turned by phase[s][k]."""
        phase = self.phase if phase is None else np.asarray(phase, dtype=float)
        turned = self.x * np.exp(1j * phase)[:, None, :]
        y = np.einsum("tak,stk->sta", self.h, turned) + self.noise
        return port(y.real) + 1j * port(y.imag)

    def data(self):
        """Mask of the vectors that carry data, by [symbol][tone]."""
        return ~self.pilot


def rayleigh_tone(rng, n_ant, nstreams):
    h = (rng.standard_normal((n_ant, nstreams)) + 1j * rng.standard_normal((n_ant, nstreams))) * H_SCALE / np.sqrt(2)
    return port(h.real) + 1j * port(h.imag)


def packet(rng, phase, n0, qam=2, nstreams=4, n_ant=4, tones=TONES, pilots=PILOTS, amp=1.0, order=None,
           noise=True):
    """One packet on i.i.d. Rayleigh tones with the stream phases phase[s][k] (radians).

    H is the channel at phase 0. Pilot tones carry A (a + jb) with a = +-1 and b = 0, drawn per
    stream and tone. With order set, every tone is drawn again until the float sorted QR picks
    that detection order, so all tones share one order.
    """
    phase = np.asarray(phase, dtype=float)
    symbols = phase.shape[0]
    qam = [qam] * nstreams if np.isscalar(qam) else list(qam)
    scale = column_scale(qam)

    # Channels
    h = np.zeros((tones, n_ant, nstreams), dtype=complex)
    for t in range(tones):
        h[t] = rayleigh_tone(rng, n_ant, nstreams)
        while order is not None and list(sqrd(h[t], qam, nstreams, n0)[2]) != list(order):
            h[t] = rayleigh_tone(rng, n_ant, nstreams)

    # Data symbols in the lattice, scaled to unit energy
    idx = np.zeros((symbols, tones, nstreams, 2), dtype=int)
    x = np.zeros((symbols, tones, nstreams), dtype=complex)
    for j in range(nstreams):
        levels = pam_levels(qam[j])
        idx[:, :, j] = rng.integers(0, levels, (symbols, tones, 2))
        lattice = 2 * idx[:, :, j] - (levels - 1)
        x[:, :, j] = (lattice[..., 0] + 1j * lattice[..., 1]) * scale[j]

    # Pilots
    pilot = np.zeros((symbols, tones), dtype=bool)
    pilot[:, pilot_tones(tones, pilots)] = True
    values = np.zeros((symbols, tones, nstreams), dtype=complex)
    values[pilot] = rng.choice([-1.0, 1.0], (int(pilot.sum()), nstreams))
    x[pilot] = amp * values[pilot]

    # Noise
    white = np.zeros((symbols, tones, n_ant), dtype=complex)
    if noise:
        white = (rng.standard_normal(white.shape) + 1j * rng.standard_normal(white.shape)) * np.sqrt(n0 / 2)
    return Packet(h, x, white, idx, pilot, values, phase, qam, nstreams, n0, amp)


def scenario(seed, n0, nstreams=4, qam=2, symbols=SYMBOLS, tones=TONES, pilots=PILOTS):
    """The accuracy packet of the pilot target: 64-QAM, every stream on its own ramp of up to
    0.5 degrees a symbol."""
    rng = np.random.default_rng(seed)
    steps = random_steps(rng, nstreams)
    return packet(rng, ramp(steps, symbols), n0, qam, nstreams, nstreams, tones, pilots)
