"""Per-tone K: tone codes, the cut of a packet and the K of each tone."""

import re
from pathlib import Path

from .consts import K_AUTO

KCODE_MAX = 63
KCODE_OFF = 24
KCODE_ZERO_H = 63
KSEL_MAX = 64
LG4_STEPS = (305, 363, 431)

# K codes of the LLR tuser and of CFG_MODE
K_CODE_OF = {4: 0, 8: 1, 16: 2, K_AUTO: 3}


def _package_resets():
    # The reset values live in the RTL package alone, so the model reads them from there
    text = (Path(__file__).resolve().parents[3] / "rtl" / "ank_pkg.sv").read_text()
    values = {}
    for name in ("T16", "T4", "SHARE16"):
        match = re.search(rf"KSEL_{name}_RESET\s*=\s*(?:\d+'d)?(\d+)\s*;", text)
        if match is None:
            raise RuntimeError(f"KSEL_{name}_RESET is missing from the RTL package")
        values[name] = int(match.group(1))
    return values


_RESETS = _package_resets()
T16_RESET = _RESETS["T16"]
T4_RESET = _RESETS["T4"]
SHARE16_RESET = _RESETS["SHARE16"]


def lg4(x):
    """floor(4 log2 x) of a 16-bit unsigned x from its leading one and the next eight bits."""
    x = int(x)
    if not 0 <= x <= 0xFFFF:
        raise ValueError(f"lg4 of {x}, which is not 16-bit unsigned")
    if x == 0:
        return 0
    b = x.bit_length() - 1
    mant = x >> (b - 8) if b >= 8 else x << (8 - b)
    return 4 * b + sum(1 for step in LG4_STEPS if mant >= step)


def derive(sqrt_n0, tones, share16):
    """L_N0 and LIMIT of a context. SQRT_N0 is 0 for N0 = 0, and lg4 gives 0 for it."""
    return lg4(sqrt_n0), (int(tones) * min(int(share16), KSEL_MAX)) // 64


def r_min(diag, nstreams):
    values = [int(v) for v in diag[:nstreams]]
    if any(v < 0 for v in values):
        raise ValueError(f"negative R_mm in {values}")
    return min(values)


def code_of(rmin, e_t, l_n0, zero_h=False, rank_def=False):
    """c_t of one tone. A zero matrix gives 63 and then a rank flag gives 0."""
    if zero_h:
        return KCODE_ZERO_H
    if rank_def:
        return 0
    raw = lg4(rmin) - 4 * int(e_t) - int(l_n0) + KCODE_OFF
    return min(max(raw, 0), KCODE_MAX)


def raw_code(rmin, e_t, l_n0):
    """The code before its clamp, 9 bits signed in the RTL."""
    return lg4(rmin) - 4 * int(e_t) - int(l_n0) + KCODE_OFF


def cumulative(codes):
    """P(c) for c = 0 to 64, the number of codes below c."""
    counts = [0] * 64
    for code in codes:
        counts[code] += 1
    prefix = [0]
    for count in counts:
        prefix.append(prefix[-1] + count)
    return prefix


def cut_of(codes, limit, t16):
    """CUT = min(T16, max { c in 0..64 : P(c) <= LIMIT })."""
    prefix = cumulative(codes)
    m = sum(1 for c in range(1, 65) if prefix[c] <= limit)
    return min(int(t16), m)


def limit_k(k, kmax):
    """A K limited to the build's largest, as kmode_limit of the RTL package does."""
    if kmax <= 4:
        return 4
    if kmax <= 8:
        return 8 if k == 8 else 4
    return k


def select(code, cut, t4, kmax=16):
    if code < cut:
        k = 16
    elif code >= t4:
        k = 4
    else:
        k = 8
    return limit_k(k, kmax)


def legal(t16, t4, share16):
    return all(0 <= int(v) <= KSEL_MAX for v in (t16, t4, share16))


def word(t16, t4, share16):
    """CFG_KSEL."""
    return (int(t16) & 0x7F) | ((int(t4) & 0x7F) << 8) | ((int(share16) & 0x7F) << 16)


def fields(value):
    return value & 0x7F, (value >> 8) & 0x7F, (value >> 16) & 0x7F
