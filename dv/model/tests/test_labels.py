"""Gray labels of both standards against their own mapping tables."""

import unittest

from ankmodel import llr

# IEEE 802.11 modulation mapping, bits of one dimension (b0 first) for each I level
IEEE_80211 = {
    0: {"0": -1, "1": 1},
    1: {"00": -3, "01": -1, "11": 1, "10": 3},
    2: {"000": -7, "001": -5, "011": -3, "010": -1, "110": 1, "111": 3, "101": 5, "100": 7},
    3: {
        "0000": -15, "0001": -13, "0011": -11, "0010": -9,
        "0110": -7, "0111": -5, "0101": -3, "0100": -1,
        "1100": 1, "1101": 3, "1111": 5, "1110": 7,
        "1010": 9, "1011": 11, "1001": 13, "1000": 15,
    },
}

# 3GPP TS 38.211 section 5.1, 16-QAM and 64-QAM written out (I bits b(i), b(i+2), b(i+4))
TS_38211_TYPED = {
    1: {"11": -3, "10": -1, "00": 1, "01": 3},
    2: {"111": -7, "110": -5, "100": -3, "101": -1, "001": 1, "000": 3, "010": 5, "011": 7},
}


def ts_38211_level(bits):
    """Unnormalized I level of TS 38.211 section 5.1 from the I bits b(i), b(i+2), ..."""
    return (1 - 2 * bits[0]) * _inner(bits[1:])


def _inner(bits):
    # 2 - (1-2b), 4 - (1-2b)[2 - (1-2b')], 8 - ... as the standard nests them
    if not bits:
        return 1
    return 2 ** len(bits) - (1 - 2 * bits[0]) * _inner(bits[1:])


def model_table(qam, std):
    L = 2 << qam
    table = {}
    for idx in range(L):
        bits = "".join(str(b) for b in llr.label_bits(idx, qam, std))
        table[bits] = 2 * idx - (L - 1)
    return table


class Labels(unittest.TestCase):
    def test_80211(self):
        for qam, table in IEEE_80211.items():
            self.assertEqual(model_table(qam, 0), table, qam)

    def test_38211_typed(self):
        for qam, table in TS_38211_TYPED.items():
            self.assertEqual(model_table(qam, 1), table, qam)

    def test_38211_formula(self):
        for qam in range(4):
            q = qam + 1
            want = {}
            for code in range(1 << q):
                bits = [(code >> (q - 1 - b)) & 1 for b in range(q)]
                want["".join(map(str, bits))] = ts_38211_level(bits)
            self.assertEqual(model_table(qam, 1), want, qam)

    def test_complement(self):
        for qam in range(4):
            for idx in range(2 << qam):
                both = llr.label(idx, qam, 0) ^ llr.label(idx, qam, 1)
                self.assertEqual(both, (1 << (qam + 1)) - 1)
