"""Integer rounding and saturation shared by every stage of the model."""


def rnd(v, n):
    v = int(v)
    n = int(n)
    if n > 0:
        return (v + (1 << (n - 1))) >> n
    return v << -n


def sat(v, w):
    top = (1 << (w - 1)) - 1
    return max(-top - 1, min(top, int(v)))


def clamp(v, low, high):
    return max(low, min(high, int(v)))


def to_signed(v, w):
    v = int(v) & ((1 << w) - 1)
    return v - (1 << w) if v >> (w - 1) else v
