"""Order tables against the paper's 16-QAM rule and Table 1."""

import unittest

from ankmodel import kbest

# "VLSI architecture of a K-best detector for MIMO-OFDM wireless communication
# systems", section 3.2, Table 1, sign(u) = sign(R_ii), from the top row down
TABLE1_64QAM = {
    6: [7, 5, 3, 1, -1, -3, -5, -7],
    5: [5, 7, 3, 1, -1, -3, -5, -7],
    4: [5, 3, 7, 1, -1, -3, -5, -7],
    3: [3, 5, 1, 7, -1, -3, -5, -7],
    2: [3, 1, 5, -1, 7, -3, -5, -7],
    1: [1, 3, -1, 5, -3, 7, -5, -7],
    0: [1, -1, 3, -3, 5, -5, 7, -7],
}

# Same table, sign(u) != sign(R_ii)
TABLE1_64QAM_NEG = {
    6: [-7, -5, -3, -1, 1, 3, 5, 7],
    5: [-5, -7, -3, -1, 1, 3, 5, 7],
    4: [-5, -3, -7, -1, 1, 3, 5, 7],
    3: [-3, -5, -1, -7, 1, 3, 5, 7],
    2: [-3, -1, -5, 1, -7, 3, 5, 7],
    1: [-1, -3, 1, -5, 3, -7, 5, 7],
    0: [-1, 1, -3, 3, -5, 5, -7, 7],
}

# Section 3.2 text for 16-QAM
RULE_16QAM = {
    2: [3, 1, -1, -3],
    1: [1, 3, -1, -3],
    0: [1, -1, 3, -3],
}


class OrderTables(unittest.TestCase):
    def test_tables(self):
        self.assertEqual(kbest.order_table(4), [RULE_16QAM[r] for r in range(3)])
        self.assertEqual(kbest.order_table(8), [TABLE1_64QAM[r] for r in range(7)])
        self.assertEqual(kbest.order_table(2), [[1, -1]])

    def check_signs(self, L, rows_pos, rows_neg):
        # |u| placed inside each region and exactly on its lower bound
        for R in (1000, 37, 1):
            for region in range(L - 1):
                for u in {region * R, region * R + R // 2}:
                    if region == 0 and u == 0:
                        continue
                    for r_sign in (1, -1):
                        for u_sign in (1, -1):
                            got = kbest.branch_order(u_sign * u, r_sign * R, L)
                            want = rows_pos[region] if u_sign == r_sign else rows_neg[region]
                            self.assertEqual(got, want, (L, u_sign * u, r_sign * R))

    def test_64qam_both_signs(self):
        self.check_signs(8, TABLE1_64QAM, TABLE1_64QAM_NEG)

    def test_16qam_both_signs(self):
        negated = {r: [-s for s in row] for r, row in RULE_16QAM.items()}
        self.check_signs(4, RULE_16QAM, negated)

    def test_boundaries(self):
        # |u| equal to k|R| takes the region above, beyond L-2 it stays in the last
        self.assertEqual(kbest.region_of(2 * 50, 50, 4), 2)
        self.assertEqual(kbest.region_of(2 * 50 - 1, 50, 4), 1)
        self.assertEqual(kbest.region_of(-6 * 50, -50, 8), 6)
        self.assertEqual(kbest.region_of(100 * 50, 50, 8), 6)
        self.assertEqual(kbest.region_of(5, 0, 16), 14)

        # sign(0) is positive
        self.assertEqual(kbest.branch_order(0, 50, 4), [1, -1, 3, -3])
        self.assertEqual(kbest.branch_order(0, -50, 4), [-1, 1, -3, 3])
        self.assertEqual(kbest.branch_order(-10, 0, 4), [-3, -1, 1, 3])

    def test_tables_are_exact_argsort(self):
        # Every row is the ascending order of |u - R s| for u inside its region, and
        # on a boundary the tie goes to the outer level
        for L in (2, 4, 8, 16):
            table = kbest.order_table(L)
            R = 64
            for u in range(0, (L + 1) * R):
                region = min(u // R, L - 2)
                row = table[region]
                dist = [abs(u - R * s) for s in row]
                self.assertEqual(dist, sorted(dist), (L, u))
                for a, b in zip(row, row[1:]):
                    if abs(u - R * a) == abs(u - R * b):
                        self.assertGreater(a, b, (L, u))
