"""Build J generator: burst rule, legality, memory formats and status words."""

import os
import tempfile
import unittest

import gen_topj
from ankmodel import framing, top


def read(folder, name):
    with open(os.path.join(folder, name)) as f:
        return [line.split() for line in f]


class Bursts(unittest.TestCase):
    def test_length_rule(self):
        self.assertEqual(gen_topj.bursts(0x1000, 40), [(0, 16), (16, 16), (32, 8)])
        # 4 KB boundary after 3 beats, then whole bursts from the page start
        self.assertEqual(gen_topj.bursts(0x1F40, 20), [(0, 3), (3, 16), (19, 1)])
        self.assertEqual(gen_topj.bursts(0x2000, 0), [])


class Legality(unittest.TestCase):
    FULL = (4, 3, 16)
    MODE = 4 | (1 << 4) | (127 << 16)
    ADDRS = (0x1000, 0x2000, 0x3000)

    def bad(self, mode=MODE, qam=0x2222, addrs=ADDRS, limits=FULL, rank_thresh=0):
        return gen_topj.illegal([mode, qam, 0, 0, rank_thresh], addrs, limits)

    def test_fields(self):
        self.assertFalse(self.bad())
        self.assertTrue(self.bad(mode=self.MODE & ~7))
        self.assertTrue(self.bad(mode=self.MODE | 5))
        self.assertTrue(self.bad(mode=self.MODE | (3 << 4), qam=0x7F2222))
        self.assertTrue(self.bad(mode=self.MODE & ~(0x7F << 16)))
        self.assertTrue(self.bad(limits=(2, 1, 4)))
        # QAM codes of absent streams are not checked
        self.assertFalse(self.bad(mode=(self.MODE & ~7) | 1, qam=0x3331, limits=(2, 1, 8)))

    def test_auto_settings(self):
        auto = self.MODE | (3 << 4)
        self.assertFalse(self.bad(mode=auto))
        self.assertFalse(self.bad(mode=auto, qam=0x40402222, rank_thresh=0x400000))
        self.assertFalse(self.bad(mode=(auto & ~7) | 2, qam=0x40401111, limits=(2, 1, 4)))
        self.assertTrue(self.bad(mode=auto, qam=0x00412222))
        self.assertTrue(self.bad(mode=auto, qam=0x41002222))
        self.assertTrue(self.bad(mode=auto, rank_thresh=0x410000))
        # Bits 31, 23 and 15 beside the fields are ignored
        self.assertFalse(self.bad(mode=auto, qam=0x80802222, rank_thresh=0xFF80FFFF & ~0x7F0000))
        # A fixed K ignores the fields
        self.assertFalse(self.bad(qam=0x7F7F2222, rank_thresh=0x7F0000))

    def test_addresses(self):
        self.assertTrue(self.bad(addrs=(0x1020, 0x2000, 0x3000)))
        self.assertTrue(self.bad(addrs=(0x1000, 0x2000, 1 << 40)))
        self.assertFalse(self.bad(addrs=(0x1000, (1 << 40) - 64, 0x3000)))


class Generate(unittest.TestCase):
    CASE = {
        "seed": "jobs_unit",
        "ring": {"slots": 4},
        "jobs": [
            {"streams": 2, "qam": "16qam", "k": 4, "tones": 3, "symbols": 3, "snr_db": 14},
            {"streams": 4, "tones": 2, "descriptor": {"mode": "0x007F0034", "qam": "0x007F2222"}},
            {"streams": 1, "qam": "qpsk", "k": 8, "tones": 5, "symbols": 1, "snr_db": 10,
             "errors": [{"on": "h", "beat": 1}, {"on": "y", "beat": 0}, {"on": "llr", "beat": 2}]},
            {"streams": 2, "tones": 2, "errors": [{"on": "desc"}]},
        ],
    }

    @classmethod
    def setUpClass(cls):
        cls.folder = tempfile.TemporaryDirectory()
        cls.jobs = gen_topj.generate(cls.CASE, cls.folder.name)
        cls.lines = {name: read(cls.folder.name, name)
                     for name in ("jobs.txt", "mem.hex", "llr.hex", "errors.txt", "ring.txt")}

    @classmethod
    def tearDownClass(cls):
        cls.folder.cleanup()

    def test_status_words(self):
        status = [int(line[1], 16) for line in self.lines["jobs.txt"]]
        self.assertEqual(status[0] & 0xFF, 0x01)
        self.assertEqual(status[0] >> 32, 9)
        self.assertEqual(status[1], 0x03)
        self.assertEqual(status[2] & 0x3F, 0x39)
        self.assertEqual(status[2] >> 32, 5)
        self.assertEqual(status[3], 0x05)
        for word in status:
            self.assertEqual(word & 0xFFFFE0C0, 0)

    def test_descriptor_layout(self):
        desc = int(self.lines["jobs.txt"][0][0], 16).to_bytes(64, "little")
        h_addr = int(self.lines["jobs.txt"][0][4], 16)
        self.assertEqual(int.from_bytes(desc[0:8], "little"), h_addr)
        mode = int.from_bytes(desc[24:28], "little")
        size = int.from_bytes(desc[36:40], "little")
        self.assertEqual(mode, 2 | (0 << 4) | (127 << 16))
        self.assertEqual(size, 2 | (2 << 16))

    def test_records_match_build_s(self):
        # The same H and y sent as build S beats give the records of job 0
        mem = {int(a, 16): int(d, 16) for a, d in self.lines["mem.hex"]}
        job = self.jobs[0]
        h_addr, tones = job["h"]
        y_addr = job["y"][0]
        h = []
        for t in range(tones):
            beat = mem[h_addr + 64 * t]
            h.append(framing.Beat(beat & ((1 << 256) - 1), t, 0))
            h.append(framing.Beat(beat >> 256, t, int(t == tones - 1)))
        y = []
        for v in range(9):
            word = (mem[y_addr + 64 * (v // 4)] >> (128 * (v % 4))) & ((1 << 128) - 1)
            y.append(framing.Beat(word, framing.y_index(tones, v), int(v == 8)))
        settings = top.Settings.from_registers(*[int.from_bytes(
            job["desc"][o:o + 4], "little") for o in (24, 28, 32, 36, 40)])
        result = top.run([settings], h, y)[0]
        records = [int(line[2], 16) for line in self.lines["llr.hex"] if line[0] == "0"]
        self.assertEqual(records, [v.tdata for v in result.vectors])

    def test_errors(self):
        # A failed H beat is a zero tone, a failed y beat four zero vectors,
        # and the failed LLR burst covers the whole 3-beat buffer
        errors = self.lines["errors.txt"]
        self.assertEqual([e[1] for e in errors], ["r", "r", "w"])
        job = self.jobs[2]
        self.assertEqual(int(errors[0][2], 16), job["h"][0] + 64)
        self.assertEqual(int(errors[2][3], 16) - int(errors[2][2], 16), 3 * 64)
        written = [int(line[3]) for line in self.lines["llr.hex"] if line[0] == "2"]
        self.assertEqual(written, [0] * 5)

    def test_no_data_for_illegal_or_failed_descriptors(self):
        self.assertEqual(self.jobs[1]["records"], [])
        self.assertEqual(self.jobs[3]["records"], [])
        self.assertEqual(int(self.lines["jobs.txt"][1][2], 16), 0)
        self.assertEqual(int(self.lines["jobs.txt"][3][2], 16), 2)


if __name__ == "__main__":
    unittest.main()
