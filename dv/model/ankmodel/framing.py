"""Framing by count on the H and y input streams."""

from dataclasses import dataclass, field

import numpy as np

from .fixed import to_signed


@dataclass
class Beat:
    tdata: int
    tuser: int
    tlast: int


@dataclass
class Framed:
    """Counted beats of one packet on one stream, padded where the packet ended early."""
    data: list = field(default_factory=list)
    perr: list = field(default_factory=list)
    errors: int = 0
    discarded: int = 0


def h_index(tones, n):
    return n // 2


def y_index(tones, n):
    return ((n // tones) << 10) | (n % tones)


def frame(beats, counts, tones, index):
    """Splits one stream into packets of counts[i] beats by the framing rules.

    Returns one Framed per packet. A stream that ends inside a packet raises ValueError,
    because the block would still be waiting for the rest.
    """
    packets = []
    pos = 0
    for count, tone_count in zip(counts, tones):
        framed = Framed(data=[0] * count, perr=[True] * count)
        n = 0
        while n < count:
            if pos >= len(beats):
                raise ValueError(f"stream ends inside packet {len(packets)} after {n} of {count} beats")
            beat = beats[pos]
            pos += 1
            wrong = beat.tuser != index(tone_count, n)
            framed.data[n] = beat.tdata
            framed.perr[n] = wrong
            n += 1

            # Early tlast pads the rest
            if beat.tlast:
                if wrong or n < count:
                    framed.errors += 1
                n = count
                break

            # Count done without tlast
            if n == count:
                framed.errors += 1
                while pos < len(beats):
                    if beats[pos].tuser == 0:
                        break
                    pos += 1
                    framed.discarded += 1
                    if beats[pos - 1].tlast:
                        break
            elif wrong:
                framed.errors += 1
        packets.append(framed)
    return packets


def h_matrix(beat0, beat1):
    """4x4 H of one tone from its two beats, row = antenna, column = stream."""
    h_re = np.zeros((4, 4), dtype=np.int64)
    h_im = np.zeros((4, 4), dtype=np.int64)
    for c in range(4):
        word = beat0 if c < 2 else beat1
        for r in range(4):
            entry = (word >> (32 * ((c % 2) * 4 + r))) & 0xFFFFFFFF
            h_re[r][c] = to_signed(entry, 16)
            h_im[r][c] = to_signed(entry >> 16, 16)
    return h_re, h_im


def h_beats_of(h_re, h_im):
    words = [0, 0]
    for c in range(4):
        for r in range(4):
            entry = (int(h_re[r][c]) & 0xFFFF) | ((int(h_im[r][c]) & 0xFFFF) << 16)
            words[c // 2] |= entry << (32 * ((c % 2) * 4 + r))
    return words


def y_vector(word):
    y_re = [to_signed(word >> (32 * r), 16) for r in range(4)]
    y_im = [to_signed(word >> (32 * r + 16), 16) for r in range(4)]
    return y_re, y_im


def y_beat_of(y_re, y_im):
    word = 0
    for r in range(4):
        word |= ((int(y_re[r]) & 0xFFFF) | ((int(y_im[r]) & 0xFFFF) << 16)) << (32 * r)
    return word
