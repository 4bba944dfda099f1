"""Per-tone K reference of the QRD benches: lg4, tone code, LIMIT and CUT as the specification gives them."""

import math

KCODE_OFF = 24
CODE_TOP = 63
CODES = 64
SHARE_WHOLE = 64
# ceil(256 * 2^(k/4)) for k = 1, 2, 3
QUARTER_STEPS = (305, 363, 431)


def lg4(x):
    """floor(4 log2 x) from the leading one and the next eight bits, 0 for x = 0."""
    if x <= 0:
        return 0
    b = x.bit_length() - 1
    mant = x << (8 - b) if b <= 8 else x >> (b - 8)
    return 4 * b + sum(mant >= step for step in QUARTER_STEPS)


def limit(tones, share16):
    """LIMIT of a packet; a SHARE16 above 64 counts as 64."""
    return tones * min(share16, SHARE_WHOLE) // SHARE_WHOLE


def tone_code(rmm, e_t, l_n0, zero_h, rank_def):
    """Code of a tone from the R_mm of its active rows."""
    value = lg4(min(rmm)) - 4 * e_t - l_n0 + KCODE_OFF
    if zero_h:
        return CODE_TOP
    if rank_def:
        return 0
    return min(max(value, 0), CODE_TOP)


def cut(codes, limit_value, t16):
    """CUT of a packet: the largest c up to T16 with at most LIMIT codes below it."""
    best = 0
    for c in range(CODES + 1):
        if sum(code < c for code in codes) <= limit_value:
            best = c
    return min(t16, best)


def self_check():
    """lg4 is floor(4 log2 x) wherever x has nine significant bits or fewer."""
    for x in range(1, 1 << 16):
        odd = x >> ((x & -x).bit_length() - 1)
        if odd < 512:
            exact = math.floor(4 * math.log2(x) + 1e-12)
            if lg4(x) != exact:
                raise SystemExit(f"lg4({x}) = {lg4(x)}, not {exact}")
    if lg4(0) != 0 or lg4(0xFFFF) != 63:
        raise SystemExit("lg4 at the ends of its range")
