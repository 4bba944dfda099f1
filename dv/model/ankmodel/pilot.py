"""Pilot phase tracking: pilot codes, phase rotation of z and R, the tap, the angle CORDIC, the loop and the phasors."""

import math

from .consts import N_ANT_FULL, Z_W
from .fixed import rnd, sat, to_signed

ANG_W = 16
ANG_TURN = 1 << ANG_W
ANG_GUARD = 2
CORDIC_ITER = 16
CORDIC_NORM = 16
CORDIC_W = 20
ANGLE_ERR_LSB = 3

PH_ANG_W = 12
PH_QUARTER = 1 << (PH_ANG_W - 2)
PH_FRAC = 14
PH_ONE = 1 << PH_FRAC
PHASOR_ERR_LSB = 13.3

PQ_FRAC = 8
R_W = 16
W_W = 32
U_W = 24
ACC_W = 35

MARK_BIT = 22
CODE_BASE = 32
INDEX_MASK = (1 << MARK_BIT) - 1
GAIN_MAX = 3

ATAN = tuple(round(math.atan(2.0 ** -i) * (1 << (ANG_W + ANG_GUARD)) / (2 * math.pi)) for i in range(CORDIC_ITER))
COS = tuple(round(PH_ONE * math.cos(2 * math.pi * i / (4 * PH_QUARTER))) for i in range(PH_QUARTER + 1))

# A sqrt(E_j) with PQ_FRAC fractional bits, by PILOT_AMP and QAM code
PQ = tuple(tuple(round(amp * math.sqrt(2 * ((2 << qam) ** 2 - 1) / 3) * (1 << PQ_FRAC)) for qam in range(4))
           for amp in (1.0, math.sqrt(0.5)))

_CODE_VALUE = {0: 0, 1: 1, 2: 0, 3: -1}


def wrap(v):
    """An integer as a 16-bit binary angle, read as signed."""
    return to_signed(v, ANG_W)


def _check(v, width, what):
    if not -(1 << (width - 1)) <= v < (1 << (width - 1)):
        raise OverflowError(f"{what}={v} exceeds {width} bits")


# Pilot codes

def decode_code(code):
    return _CODE_VALUE[code & 3], _CODE_VALUE[(code >> 2) & 3]


def encode_code(a, b):
    return (a & 3) | ((b & 3) << 2)


def codes_of(tuser, width=N_ANT_FULL):
    """Pilot codes of a y beat's tuser, one per stream, or None when the mark is clear."""
    if not (tuser >> MARK_BIT) & 1:
        return None
    return [(tuser >> (CODE_BASE + 4 * j)) & 0xF for j in range(width)]


def tuser_of(tone, symbol, codes=None):
    """tuser of a y beat, with the pilot mark and codes when codes is given."""
    tuser = (symbol << 10) | tone
    if codes is not None:
        tuser |= 1 << MARK_BIT
        for j, code in enumerate(codes):
            tuser |= (code & 0xF) << (CODE_BASE + 4 * j)
    return tuser


def values_of(codes, nstreams):
    """(a, b) of every stream, with absent streams at 0."""
    return [decode_code(code) if j < nstreams else (0, 0) for j, code in enumerate(codes)]


# Phasors

def phasor_angle(phi):
    """Phasor angle psi (PH_ANG_W bits) of a 16-bit loop phase."""
    return ((phi + (1 << (ANG_W - PH_ANG_W - 1))) >> (ANG_W - PH_ANG_W)) % (1 << PH_ANG_W)


def applied_angle(phi):
    """Psi, the angle of the phasor in force, in 16-bit units."""
    return wrap(phasor_angle(phi) << (ANG_W - PH_ANG_W))


def phasor(psi):
    """e^(j psi) from the quarter-wave table, PH_FRAC fractional bits."""
    psi %= 1 << PH_ANG_W
    quadrant, i = divmod(psi, PH_QUARTER)
    c, s = COS[i], COS[PH_QUARTER - i]
    return ((c, s), (-s, c), (-c, -s), (s, -c))[quadrant]


def entry_phasors(phis, n_ant=N_ANT_FULL):
    """Phasors of one table entry: e^(-j Psi_k) per stream and e^(j (Psi_b - Psi_a)) per pair a < b."""
    psi = [phasor_angle(phis[k]) for k in range(n_ant)]
    streams = []
    for k in range(n_ant):
        re, im = phasor(psi[k])
        streams.append((re, -im))
    pairs = {}
    for a in range(n_ant):
        for b in range(a + 1, n_ant):
            pairs[(a, b)] = phasor(psi[b] - psi[a])
    return streams, pairs


def pair_phasor(pairs, a, b):
    """Phasor of an entry in a row of stream a against stream b, the conjugate for a > b."""
    if a < b:
        return pairs[(a, b)]
    re, im = pairs[(b, a)]
    return re, -im


def _turn(v_re, v_im, p_re, p_im, width):
    """Complex product with a phasor, rounded and saturated; returns the parts and a saturation flag."""
    re = rnd(v_re * p_re - v_im * p_im, PH_FRAC)
    im = rnd(v_re * p_im + v_im * p_re, PH_FRAC)
    out_re, out_im = sat(re, width), sat(im, width)
    return out_re, out_im, (out_re, out_im) != (re, im)


def rotate_z(z_re, z_im, perm, streams, n_ant=N_ANT_FULL):
    """z' of the first n_ant rows, each turned by its stream's phasor, and the saturation flag."""
    out_re, out_im = list(z_re), list(z_im)
    zsat = False
    for m in range(n_ant):
        p_re, p_im = streams[perm[m]]
        out_re[m], out_im[m], clipped = _turn(int(z_re[m]), int(z_im[m]), p_re, p_im, Z_W)
        zsat = zsat or clipped
    return out_re, out_im, zsat


def rotate_slices(slices, perm, pairs, nstreams):
    """R slices with every off-diagonal entry of pairs 1 to N turned by its pair phasor."""
    out = []
    for p, (rmm, off_re, off_im) in enumerate(slices, start=1):
        off_re, off_im = list(off_re), list(off_im)
        if p <= nstreams:
            m = nstreams - p
            for k in range(1, p):
                q_re, q_im = pair_phasor(pairs, perm[m], perm[m + k])
                off_re[k - 1], off_im[k - 1], _ = _turn(off_re[k - 1], off_im[k - 1], q_re, q_im, R_W)
        out.append((rmm, off_re, off_im))
    return out


# Pilot tap

def tap(z_re, z_im, slices, perm, row_qam, values, amp, nstreams):
    """Tap terms of one pilot vector from z' and R': one (pair, stream, t_re, t_im) per active row.

    values holds (a, b) per stream in stream order.
    """
    terms = []
    for p in range(1, nstreams + 1):
        m = nstreams - p
        _, off_re, off_im = slices[p - 1]
        w_re = 0
        w_im = 0
        for k in range(1, p):
            a, b = values[perm[m + k]]
            v_re = off_re[k - 1] * a - off_im[k - 1] * b
            v_im = off_re[k - 1] * b + off_im[k - 1] * a
            w_re += v_re * PQ[amp][row_qam[m + k]]
            w_im += v_im * PQ[amp][row_qam[m + k]]
        _check(w_re, W_W, "w_re")
        _check(w_im, W_W, "w_im")
        u_re = int(z_re[m]) - rnd(w_re, PQ_FRAC)
        u_im = int(z_im[m]) - rnd(w_im, PQ_FRAC)
        _check(u_re, U_W, "u_re")
        _check(u_im, U_W, "u_im")
        a, b = values[perm[m]]
        terms.append((p, perm[m], u_re * a + u_im * b, u_im * a - u_re * b))
    return terms


# Angle and loop

def vector_angle(c_re, c_im):
    """delta = angle(c) as a 16-bit binary angle by the vectoring CORDIC, or None for c = 0."""
    c_re, c_im = int(c_re), int(c_im)
    mx = max(abs(c_re), abs(c_im))
    if mx == 0:
        return None

    # Normalization
    sh = mx.bit_length() - CORDIC_NORM
    x = c_re >> sh if sh >= 0 else c_re << -sh
    y = c_im >> sh if sh >= 0 else c_im << -sh

    # Quadrant
    ang = 0
    if x < 0:
        x, y = -x, -y
        ang = 1 << (ANG_W + ANG_GUARD - 1)

    for i in range(CORDIC_ITER):
        if y >= 0:
            x, y, ang = x + (y >> i), y - (x >> i), ang + ATAN[i]
        else:
            x, y, ang = x - (y >> i), y + (x >> i), ang - ATAN[i]
        _check(x, CORDIC_W, "cordic x")
        _check(y, CORDIC_W, "cordic y")
    return wrap(rnd(ang, ANG_GUARD))


def loop_step(theta, phi_next, gain):
    """Phi(s+2) from the estimate of symbol s and the phase of symbol s+1, in binary angles."""
    return wrap(phi_next + (wrap(theta - phi_next) >> gain))


class PhaseLoop:
    """Phase in force for every symbol of a packet, with the two-symbol lag.

    With turn=None the angles are radians and the loop shift a division by 2^gain, which
    is the floating-point tracker's form of the same loop. Symbols 0 and 1 use phase 0, and a
    stream without an estimate keeps the phase of the symbol before.
    """

    def __init__(self, streams, gain, turn=ANG_TURN):
        if not 0 <= gain <= GAIN_MAX:
            raise ValueError(f"loop shift {gain} is illegal")
        self.streams = streams
        self.gain = gain
        self.turn = turn
        self.phases = {0: [0] * streams, 1: [0] * streams}

    def _wrap(self, v):
        if self.turn is None:
            return math.remainder(v, 2 * math.pi)
        return wrap(v)

    def phase(self, symbol):
        return list(self.phases[symbol])

    def update(self, symbol, estimates):
        """Sets the phases of symbol + 2 from the estimates of symbol (None where there is none)."""
        nxt = self.phases[symbol + 1]
        out = []
        for k in range(self.streams):
            theta = estimates[k]
            if theta is None:
                out.append(nxt[k])
            elif self.turn is None:
                out.append(self._wrap(nxt[k] + self._wrap(theta - nxt[k]) / (1 << self.gain)))
            else:
                out.append(loop_step(theta, nxt[k], self.gain))
        self.phases[symbol + 2] = out
        return out


# State of the block across packets

class State:
    """What outlives a packet: the tracked-symbol count and PILOT_PHASE0 to 7."""

    def __init__(self, n_ant=N_ANT_FULL):
        self.n_ant = n_ant
        self.count = 0
        self.phase_regs = [0] * 8

    def reset(self):
        """Soft reset, which keeps the phase registers."""
        self.count = 0


class PacketTrack:
    """Tracking of one PILOT packet: phasors per symbol, taps, and the update after each symbol."""

    def __init__(self, settings, state):
        self.settings = settings
        self.state = state
        self.n_ant = state.n_ant
        self.loop = PhaseLoop(self.n_ant, settings.pilot_gain)
        self.acc = {}
        self.symbol = None
        self.streams = None
        self.pairs = None
        self.history = []

    def begin_symbol(self, symbol):
        self.symbol = symbol
        self.parity = self.state.count % 2
        self.streams, self.pairs = entry_phasors(self.loop.phase(symbol), self.n_ant)
        self.acc = {}

    def rotate(self, z_re, z_im, slices, perm, nstreams):
        z_re, z_im, zsat = rotate_z(z_re, z_im, perm, self.streams, self.n_ant)
        return z_re, z_im, rotate_slices(slices, perm, self.pairs, nstreams), zsat

    def add(self, z_re, z_im, slices, perm, row_qam, codes, nstreams):
        values = values_of(codes, nstreams)
        for p, k, t_re, t_im in tap(z_re, z_im, slices, perm, row_qam, values, self.settings.pilot_amp, nstreams):
            acc_re, acc_im = self.acc.get((p, k), (0, 0))
            acc_re += t_re
            acc_im += t_im
            _check(acc_re, ACC_W, "accumulator")
            _check(acc_im, ACC_W, "accumulator")
            self.acc[(p, k)] = (acc_re, acc_im)

    def sums(self):
        c = [[0, 0] for _ in range(self.n_ant)]
        for (_, k), (acc_re, acc_im) in self.acc.items():
            c[k][0] += acc_re
            c[k][1] += acc_im
        return [tuple(v) for v in c]

    def end_symbol(self):
        """Update after the symbol's last vector: estimates, PILOT_PHASE and the phase of symbol + 2."""
        s = self.symbol
        in_force = self.loop.phase(s)
        c = self.sums()
        estimates = []
        for k in range(self.n_ant):
            delta = vector_angle(*c[k])
            if delta is None:
                estimates.append(None)
                continue
            theta = wrap(applied_angle(in_force[k]) + delta)
            estimates.append(theta)
            self.state.phase_regs[k] = theta & (ANG_TURN - 1)
        nxt = self.loop.update(s, estimates)
        self.history.append({"symbol": s, "count": self.state.count, "phase": in_force, "c": c,
                             "estimate": estimates, "next": nxt})
        self.state.count += 1
        return estimates
