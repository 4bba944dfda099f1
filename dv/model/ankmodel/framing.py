"""Framing by count on the H and y input streams."""

from dataclasses import dataclass, field

import numpy as np

from .consts import ant_w, h_beats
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
    tuser: list = field(default_factory=list)
    errors: int = 0
    discarded: int = 0


def h_index(tones, n):
    """Tone index of H beat n with two beats per tone, the format up to four antennas."""
    return n // 2


def h_index_of(n_ant):
    """Tone index of H beat n in the format of a build of n_ant antennas."""
    beats = h_beats(n_ant)
    return lambda tones, n: n // beats


def y_index(tones, n):
    return ((n // tones) << 10) | (n % tones)


def frame(beats, counts, tones, index, index_mask=None):
    """Splits one stream into packets of counts[i] beats by the framing rules.

    Returns one Framed per packet, with the tuser of every counted beat and None at a padded
    place. index_mask selects the tuser bits that hold the indices, all of them when None. A
    stream that ends inside a packet raises ValueError, because the block would still be
    waiting for the rest.
    """
    def indices(beat):
        return beat.tuser if index_mask is None else beat.tuser & index_mask

    packets = []
    pos = 0
    for count, tone_count in zip(counts, tones):
        framed = Framed(data=[0] * count, perr=[True] * count, tuser=[None] * count)
        n = 0
        while n < count:
            if pos >= len(beats):
                raise ValueError(f"stream ends inside packet {len(packets)} after {n} of {count} beats")
            beat = beats[pos]
            pos += 1
            wrong = indices(beat) != index(tone_count, n)
            framed.data[n] = beat.tdata
            framed.tuser[n] = beat.tuser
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
                    if indices(beats[pos]) == 0:
                        break
                    pos += 1
                    framed.discarded += 1
                    if beats[pos - 1].tlast:
                        break
            elif wrong:
                framed.errors += 1
        packets.append(framed)
    return packets


def frame_prior(beats, packets):
    """The prior stream framed against the APRIORI packets of a packet sequence, by the rules
    and counts of y. Returns one Framed per packet, None for a packet without APRIORI."""
    taking = [p for p in packets if p.apriori]
    framed = iter(frame(beats, [p.tones * p.symbols for p in taking], [p.tones for p in taking], y_index))
    return [next(framed) if p.apriori else None for p in packets]


def h_matrix(*words):
    """H of one tone from its ANT_W / 2 beats, row = antenna, column = stream.

    Two beats give the 4x4 matrix of the four-antenna format, four beats the 8x8 one.
    """
    width = 2 * len(words)
    h_re = np.zeros((width, width), dtype=np.int64)
    h_im = np.zeros((width, width), dtype=np.int64)
    for c in range(width):
        word = words[c // 2]
        for r in range(width):
            entry = (word >> (32 * ((c % 2) * width + r))) & 0xFFFFFFFF
            h_re[r][c] = to_signed(entry, 16)
            h_im[r][c] = to_signed(entry >> 16, 16)
    return h_re, h_im


def h_beats_of(h_re, h_im, width=None):
    """tdata of a tone's H beats. width is ANT_W, by default the matrix's own (at least 4)."""
    rows, cols = np.shape(h_re)
    width = width or ant_w(max(rows, cols))
    if rows > width or cols > width or width % 2:
        raise ValueError(f"a {rows}x{cols} H does not fit beats of {width} antennas")
    words = [0] * (width // 2)
    for c in range(cols):
        for r in range(rows):
            entry = (int(h_re[r][c]) & 0xFFFF) | ((int(h_im[r][c]) & 0xFFFF) << 16)
            words[c // 2] |= entry << (32 * ((c % 2) * width + r))
    return words


def y_vector(word, width=4):
    y_re = [to_signed(word >> (32 * r), 16) for r in range(width)]
    y_im = [to_signed(word >> (32 * r + 16), 16) for r in range(width)]
    return y_re, y_im


def y_beat_of(y_re, y_im):
    word = 0
    for r in range(len(y_re)):
        word |= ((int(y_re[r]) & 0xFFFF) | ((int(y_im[r]) & 0xFFFF) << 16)) << (32 * r)
    return word
