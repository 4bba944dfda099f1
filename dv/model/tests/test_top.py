"""Generator output for the model's own example cases."""

import json
import os
import tempfile
import unittest

import gen_top
from ankmodel import top

CASES = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases")


def generate(name, folder):
    with open(os.path.join(CASES, name + ".json")) as f:
        case = json.load(f)
    out = os.path.join(folder, name)
    gen_top.generate(case, out)
    files = {}
    for file in ("packets.txt", "h.hex", "y.hex", "llr.hex", "summary.txt"):
        with open(os.path.join(out, file)) as f:
            files[file] = [line.split() for line in f]
    return files


class Generator(unittest.TestCase):
    @classmethod
    def setUpClass(cls):
        cls.folder = tempfile.TemporaryDirectory()
        cls.files = {name: generate(name, cls.folder.name)
                     for name in ("basic_64qam_k8", "mixed_modes", "special_channels", "stream_faults")}

    @classmethod
    def tearDownClass(cls):
        cls.folder.cleanup()

    def test_formats(self):
        widths = {"packets.txt": [8] * 5, "h.hex": [64, 3, 1], "y.hex": [32, 6, 1], "llr.hex": [64, 8, 8, 1]}
        for files in self.files.values():
            for file, width in widths.items():
                for fields in files[file]:
                    self.assertEqual([len(f) for f in fields], width, file)
                    self.assertTrue(all(int(f, 16) >= 0 for f in fields))

    def test_vectors_in_order(self):
        for name, files in self.files.items():
            settings = [top.Settings.from_registers(*(int(v, 16) for v in line)) for line in files["packets.txt"]]
            beats = iter(files["llr.hex"])
            for p in settings:
                keep = 0
                for j in range(p.nstreams):
                    keep |= ((1 << (2 * (p.qam[j] + 1))) - 1) << (8 * j)
                for n in range(p.tones * p.symbols):
                    tdata, tkeep, tuser, tlast = (int(f, 16) for f in next(beats))
                    self.assertEqual(tkeep, keep, name)
                    self.assertEqual(tdata & ~self.byte_mask(keep), 0, name)
                    self.assertEqual(tuser & 0x3FFFFF, ((n // p.tones) << 10) | (n % p.tones), name)
                    self.assertEqual(tuser >> 27, 0)
                    self.assertEqual(tlast, int(n == p.tones * p.symbols - 1), name)
            self.assertIsNone(next(beats, None))

    @staticmethod
    def byte_mask(keep):
        return sum(0xFF << (8 * b) for b in range(32) if keep >> b & 1)

    def test_fault_counts(self):
        rows = self.files["stream_faults"]["summary.txt"]
        header = rows[0]
        table = [dict(zip(header, map(int, row))) for row in rows[1:]]
        self.assertEqual([r["y_proto_err"] for r in table], [1, 1, 1, 1, 0, 0, 0])
        self.assertEqual([r["h_proto_err"] for r in table], [0, 0, 0, 0, 1, 2, 0])
        self.assertEqual([r["perr"] for r in table], [0, 1, 3, 0, 0, 0, 0])
        self.assertEqual([r["y_beats"] for r in table], [9, 8, 5, 8, 4, 4, 2])

    def test_special_channels(self):
        rows = self.files["special_channels"]["summary.txt"]
        table = [dict(zip(rows[0], map(int, row))) for row in rows[1:]]
        self.assertEqual(table[1]["rank_def_tones"], 4)
        self.assertEqual(table[0]["rank_def_tones"] + table[2]["rank_def_tones"], 0)

    def test_repeatable(self):
        with tempfile.TemporaryDirectory() as folder:
            again = generate("mixed_modes", folder)
        self.assertEqual(again, self.files["mixed_modes"])


class Settings(unittest.TestCase):
    def test_registers_round_trip(self):
        cfg = top.Settings(nstreams=3, qam=[3, 0, 1, 2], k=16, std=1, clip=60, n0reg=0x1234567,
                           tones=1024, symbols=4096, rank_thresh=0xBEEF)
        self.assertEqual(top.Settings.from_registers(*cfg.registers()), cfg)
        self.assertEqual(top.Settings(tones=1024, symbols=8).registers()[0], 0x007F0014)
        self.assertEqual(top.Settings(tones=1024, symbols=8).registers()[3], 0x000703FF)

    def test_unknown_key(self):
        with self.assertRaises(ValueError):
            gen_top.check_keys({"packets": [{"stream": 4}]})


class FullTone(unittest.TestCase):
    @staticmethod
    def packet(channel, build):
        spec = {"streams": 4, "qam": "qpsk", "k": 4, "tones": 3, "n0reg": 0, "noise": False,
                "channel": channel, "full_tones": [1]}
        if channel == "rayleigh":
            del spec["full_tones"]
        return {"seed": "full_tone", "build": build, "packets": [spec]}

    def test_lowest_exponent(self):
        # b = 32 gives e_t = NT - 14: -2 up to four antennas, -3 at eight
        for build, lowest, beats in (("full", -2, 2), ("eight", -3, 4)):
            with tempfile.TemporaryDirectory() as folder:
                full = gen_top.generate(self.packet("full_tone", build), os.path.join(folder, "full"))
                plain = gen_top.generate(self.packet("rayleigh", build), os.path.join(folder, "plain"))
                lines = {}
                for name in ("full", "plain"):
                    with open(os.path.join(folder, name, "h.hex")) as f:
                        lines[name] = f.read().splitlines()
            self.assertEqual([t.e_t for t in full[0].tones][1], lowest)
            self.assertGreater(min(t.e_t for t in plain[0].tones), lowest)

            # The other tones keep the draws of a Rayleigh packet
            for t in (0, 2):
                self.assertEqual(lines["full"][t * beats:(t + 1) * beats], lines["plain"][t * beats:(t + 1) * beats])
            self.assertNotEqual(lines["full"][beats:2 * beats], lines["plain"][beats:2 * beats])

    def test_expected_exponents(self):
        case = self.packet("full_tone", "full")
        case["packets"][0]["expect"] = {"e_t": [-2, -2, -2]}
        with tempfile.TemporaryDirectory() as folder:
            with self.assertRaises(ValueError):
                gen_top.generate(case, folder)
