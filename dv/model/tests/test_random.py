"""Random top-level cases, faulty-beat places and the search notes."""

import os
import tempfile
import unittest

import gen_top
import random_case
from ankmodel import framing, kbest
from ankmodel.consts import PED_MAX


class RandomCase(unittest.TestCase):
    def test_repeatable(self):
        self.assertEqual(random_case.draw(7), random_case.draw(7))
        self.assertNotEqual(random_case.draw(7), random_case.draw(8))

    def test_case_rules(self):
        for seed in range(1, 21):
            case = random_case.draw(seed, budget=2000)
            gen_top.check_keys(case)
            gen_top.check_schedule(case)
            packets = case["packets"]
            self.assertGreaterEqual(sum(p["tones"] * p["symbols"] for p in packets), 2000)
            for spec in packets:
                self.assertTrue(1 <= spec["tones"] <= 1024 and 1 <= spec["symbols"] <= 8)

            # Special packets sit in the last segment, which always drains
            last = case["schedule"][-1]
            tail = packets[len(packets) - last["packets"]:]
            self.assertEqual(last["end"], "drain")
            self.assertTrue(any(p.get("channel") == "singular" for p in tail))
            self.assertTrue(any("y_gain" in p for p in tail))
            self.assertTrue(any(isinstance(p["qam"], list) and len(set(p["qam"])) > 1 for p in tail))

            # No stream fault near a cut
            first = 0
            for segment in case["schedule"]:
                if segment["end"] != "drain":
                    end = first + segment["packets"]
                    for spec in packets[max(first, end - random_case.CLEAN_TAIL):end]:
                        self.assertNotIn("faults", spec)
                first += segment["packets"]

    def test_generated_files(self):
        with tempfile.TemporaryDirectory() as folder:
            results = gen_top.generate({"random": 3, "budget": 300}, folder)
            with open(os.path.join(folder, "notes.txt")) as f:
                notes = f.read().split()
            with open(os.path.join(folder, "schedule.txt")) as f:
                lines = [line.split() for line in f]
        self.assertEqual(len(notes), sum(len(r.vectors) for r in results))
        segments = [line for line in lines if line[0] == "segment"]
        commits = [line for line in lines if line[0] == "commit"]
        self.assertEqual(int(segments[-1][2]) + 1, len(results))
        self.assertEqual(len(commits), len(results))
        self.assertTrue(all(len(line) == 15 for line in segments))


class ErrorBeats(unittest.TestCase):
    def beats(self, tones, symbols):
        count = tones * symbols
        return [framing.Beat(n, framing.y_index(tones, n), int(n == count - 1)) for n in range(count)]

    def places(self, beats, tones, symbols):
        counts = [tones * symbols]
        framed = framing.frame(beats, counts, [tones], framing.y_index)
        places = gen_top.error_beats(beats, counts, [tones], framing.y_index)
        self.assertEqual(len(places), framed[0].errors)
        return places

    def test_rules(self):
        beats = self.beats(4, 2)
        self.assertEqual(self.places(beats, 4, 2), [])
        beats[3].tuser ^= 1
        beats[5].tuser ^= 1
        self.assertEqual(self.places(beats, 4, 2), [3, 5])

        beats = self.beats(4, 2)
        beats[4].tlast = 1
        self.assertEqual(self.places(beats[:5], 4, 2), [4])

        beats = self.beats(4, 2)
        beats[-1].tlast = 0
        self.assertEqual(self.places(beats, 4, 2), [7])

    def test_wrong_index_run(self):
        beats = gen_top.apply_faults(self.beats(4, 2), [{"kind": "wrong_index", "beat": 2, "count": 5}],
                                     8, framing.y_index, 4, gen_top.Y_TUSER_MASK)
        self.assertEqual(self.places(beats, 4, 2), [2, 3, 4, 5, 6])

    def test_surplus_index_fits_the_port(self):
        beats = [framing.Beat(0, framing.h_index(1024, n), int(n == 2047)) for n in range(2048)]
        beats = gen_top.apply_faults(beats, [{"kind": "surplus"}], 2048, framing.h_index, 1024,
                                     gen_top.H_TUSER_MASK)
        self.assertEqual(beats[-1].tuser, 0)


class SearchNotes(unittest.TestCase):
    def test_ties_and_saturation(self):
        real = [[kbest.Path(ped=3), kbest.Path(ped=5)], [kbest.Path(ped=4), kbest.Path(ped=4)]]
        passed = [[kbest.Path(ped=PED_MAX), kbest.Path(ped=PED_MAX)]] * 6
        notes = kbest.search_notes(real + passed, 1)
        self.assertTrue(notes["ped_tie"])
        self.assertFalse(notes["ped_sat_stage"])

        real[1][1].ped = PED_MAX
        notes = kbest.search_notes(real + passed, 1)
        self.assertFalse(notes["ped_tie"])
        self.assertTrue(notes["ped_sat_stage"])
