"""Framing faults on both streams, with exact expected outputs."""

import unittest

from ankmodel import framing, top
from ankmodel.framing import Beat


def y_beats(tones, symbols, base):
    beats = [Beat(base + n, framing.y_index(tones, n), 0) for n in range(tones * symbols)]
    beats[-1].tlast = 1
    return beats


def frame_y(beats, sizes):
    return framing.frame(beats, [t * s for t, s in sizes], [t for t, _ in sizes], framing.y_index)


class Framing(unittest.TestCase):
    def test_clean(self):
        beats = y_beats(3, 2, 100) + y_beats(2, 1, 200)
        first, second = frame_y(beats, [(3, 2), (2, 1)])
        self.assertEqual(first.data, [100, 101, 102, 103, 104, 105])
        self.assertEqual(second.data, [200, 201])
        self.assertEqual((first.errors, second.errors), (0, 0))
        self.assertFalse(any(first.perr + second.perr))

    def test_wrong_index(self):
        beats = y_beats(3, 2, 100) + y_beats(2, 1, 200)
        beats[4].tuser ^= 1
        first, second = frame_y(beats, [(3, 2), (2, 1)])
        self.assertEqual(first.data, [100, 101, 102, 103, 104, 105])
        self.assertEqual(first.perr, [False] * 4 + [True, False])
        self.assertEqual(first.errors, 1)
        self.assertEqual(second.data, [200, 201])

    def test_early_tlast(self):
        beats = y_beats(3, 2, 100)[:3] + y_beats(2, 1, 200)
        beats[2].tlast = 1
        first, second = frame_y(beats, [(3, 2), (2, 1)])
        self.assertEqual(first.data, [100, 101, 102, 0, 0, 0])
        self.assertEqual(first.perr, [False] * 3 + [True] * 3)
        self.assertEqual(first.errors, 1)
        self.assertEqual((second.data, second.errors), ([200, 201], 0))

    def test_missing_tlast(self):
        beats = y_beats(3, 2, 100) + y_beats(2, 1, 200)
        beats[5].tlast = 0
        first, second = frame_y(beats, [(3, 2), (2, 1)])
        self.assertEqual(first.data, [100, 101, 102, 103, 104, 105])
        self.assertEqual(first.perr, [False] * 6)
        self.assertEqual((first.errors, first.discarded), (1, 0))
        self.assertEqual((second.data, second.errors), ([200, 201], 0))

    def test_surplus_beat(self):
        # The surplus beat carries tlast and is discarded, the next packet is not shifted
        beats = y_beats(3, 2, 100)
        beats[5].tlast = 0
        beats.append(Beat(999, framing.y_index(3, 6), 1))
        beats += y_beats(2, 1, 200)
        first, second = frame_y(beats, [(3, 2), (2, 1)])
        self.assertEqual(first.data, [100, 101, 102, 103, 104, 105])
        self.assertEqual((first.errors, first.discarded), (1, 1))
        self.assertEqual((second.data, second.errors), ([200, 201], 0))

    def test_discard_until_tlast(self):
        beats = y_beats(2, 1, 100)
        beats[1].tlast = 0
        beats += [Beat(900, 5, 0), Beat(901, 6, 0), Beat(902, 7, 1), Beat(903, 8, 0), Beat(201, 1, 1)]
        first, second = frame_y(beats, [(2, 1), (2, 1)])
        self.assertEqual(first.discarded, 3)

        # Beat 903 is taken as the next packet's first beat, with a wrong index
        self.assertEqual(second.data, [903, 201])
        self.assertEqual(second.perr, [True, False])
        self.assertEqual(second.errors, 1)

    def test_h_early_tlast(self):
        beats = [Beat(10 + n, n // 2, 0) for n in range(3)]
        beats[-1].tlast = 1
        (packet,) = framing.frame(beats, [6], [3], framing.h_index)
        self.assertEqual(packet.data, [10, 11, 12, 0, 0, 0])
        self.assertEqual(packet.errors, 1)

    def test_stream_ends_inside_packet(self):
        with self.assertRaises(ValueError):
            frame_y(y_beats(2, 2, 0)[:3], [(2, 2)])


class PaddedVectors(unittest.TestCase):
    def test_padded_vector_is_zero_y(self):
        settings = top.Settings(nstreams=2, qam=[1, 1, 0, 0], k=4, n0reg=5000, tones=2, symbols=2)
        h_beats = [Beat(0x0123_4567_89AB_CDEF_1357_2468 * (n + 1), n // 2, n == 3) for n in range(4)]
        y_full = [Beat(0x0100_0200_0300_0400 * (n + 3), framing.y_index(2, n), n == 3) for n in range(4)]

        # y beat 1 ends the packet early, beats 2 and 3 must come out as for y = 0
        early = [Beat(b.tdata, b.tuser, n == 1) for n, b in enumerate(y_full[:2])]
        zero = y_full[:2] + [Beat(0, framing.y_index(2, n), n == 3) for n in (2, 3)]
        (got,) = top.run([settings], h_beats, early)
        (want,) = top.run([settings], h_beats, zero)
        self.assertEqual(len(got.vectors), 4)
        self.assertEqual([v.tdata for v in got.vectors], [v.tdata for v in want.vectors])
        self.assertEqual([v.flags["perr"] for v in got.vectors], [False, False, True, True])
        self.assertEqual([v.tlast for v in got.vectors], [0, 0, 0, 1])
        self.assertEqual(got.y_errors, 1)
