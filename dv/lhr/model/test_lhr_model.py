# Tychy-LHR model self-tests

import math
import time
import unittest

import numpy as np

from . import detect, scenes
from . import lhr_model as lm


def say(text):
    print(f"  {text}", flush=True)


class Group(unittest.TestCase):
    @classmethod
    def setUpClass(cls):
        print(f"\nmodel: {cls.__name__}", flush=True)


def column_of(events, number=0, azimuth=0, shots=1):
    return lm.Column(number, azimuth, shots, list(events))


def spike_config(**fields):
    # Identity filter, zero threshold and unit geometry, so f equals h
    values = dict(weight=[0, 0, 0, 1, 0, 0, 0], thr_k=0, thr_floor=0, range_scale=65536,
                  cos_el=[32767] * 16, sin_el=[0] * 16)
    values.update(fields)
    return lm.Config(**values)


def filtered_with(values):
    # Place f values by bin into the b = -1 .. 1024 array
    filtered = np.zeros(lm.BINS + 2, dtype=np.int64)
    for b, value in values.items():
        filtered[b + 1] = value
    return filtered


class BeatTests(Group):
    def test_pack_events(self):
        data = lm.pack_events([(1, 2, 0x1234), (0, 0, 0), (1, 3, 5), (1, 0, 0x3FFF)])
        self.assertEqual(data & 0x1FFFF, 0x19234)
        self.assertEqual((data >> 17) & 0x1FFFF, 0)
        self.assertEqual((data >> 34) & 0x1FFFF, 0x1C005)
        self.assertEqual(data >> 51, 0x13FFF)
        self.assertEqual(lm.unpack_events(data), [(2, 0x1234), (11, 5), (12, 0x3FFF)])

    def test_split_columns(self):
        event = lm.pack_events([(1, 1, 7), (0, 0, 0), (0, 0, 0), (1, 3, 9)])
        beats = [
            (lm.SHOT, 0), (lm.EVENTS, event),
            (lm.COLUMN, 0x123),
            (lm.SHOT, 0), (lm.RESERVED, event), (lm.EVENTS, event), (lm.SHOT, 0),
            (lm.COLUMN, 0xFFFF_FABC),
            (lm.COLUMN, 5),
            (lm.EVENTS, event),
        ]
        columns = lm.split_columns(beats)
        self.assertEqual(len(columns), 2)
        self.assertEqual((columns[0].number, columns[0].azimuth, columns[0].shots), (0, 0xABC, 2))
        self.assertEqual(columns[0].events, [(1, 7), (15, 9)])
        self.assertEqual((columns[1].number, columns[1].azimuth, columns[1].shots), (1, 5, 0))
        self.assertEqual(columns[1].events, [])

    def test_register_writes(self):
        cfg = lm.Config(weight=[1, 2, 3, 4, 5, 6, 7], ring_base=0x12_3456_7000, ring_size=20)
        cfg.range_offset[3] = -2
        cfg.az_offset[15] = 0xFFF
        cfg.sin_el[0] = -32768
        writes = dict(cfg.register_writes())
        self.assertEqual(len(writes), 13 + 64)
        self.assertEqual(writes[0x030], 0x04030201)
        self.assertEqual(writes[0x034], 0x00070605)
        self.assertEqual(writes[0x050], 0x34567000)
        self.assertEqual(writes[0x054], 0x12)
        self.assertEqual(writes[0x058], 20)
        self.assertEqual(writes[0x020], 0xFFFF)
        self.assertEqual(writes[0x02C], 4)
        self.assertEqual(writes[0x130], 0xFFFE)
        self.assertEqual(writes[0x1F4], 0xFFF)
        self.assertEqual(writes[0x10C], 0x8000)
        with self.assertRaises(ValueError):
            lm.Config(num_returns=0).register_writes()
        with self.assertRaises(ValueError):
            lm.Config(ring_base=0x800).register_writes()


class HistogramTests(Group):
    def test_gate_edges(self):
        cfg = lm.Config(gate_start=100, bin_shift=2, chan_enable=0xFFFF & ~(1 << 9))
        events = [(0, 99), (0, 100), (0, 103), (0, 104), (0, 4195), (0, 4196), (9, 200)]
        hist, totals, saturated, taken, gated = lm.histogram(cfg, events)
        self.assertEqual((taken, gated), (4, 3))
        self.assertEqual(hist[0, 0], 2)
        self.assertEqual(hist[0, 1], 1)
        self.assertEqual(hist[0, 1023], 1)
        self.assertEqual(int(hist.sum()), 4)
        self.assertEqual(totals[0], 4)
        self.assertEqual(totals[9], 0)
        self.assertEqual(saturated, 0)

    def test_gate_at_zero_shift(self):
        cfg = lm.Config()
        _, totals, _, taken, gated = lm.histogram(cfg, [(4, 0), (4, 1023), (4, 1024), (4, 16383)])
        self.assertEqual((taken, gated, int(totals[4])), (2, 2, 2))

    def test_saturation(self):
        cfg = lm.Config()
        hist, _, saturated, _, _ = lm.histogram(cfg, [(2, 10)] * 1023)
        self.assertEqual((hist[2, 10], saturated), (1023, 0))
        hist, totals, saturated, _, _ = lm.histogram(cfg, [(2, 10)] * 1024 + [(7, 3)] * 1100)
        self.assertEqual((hist[2, 10], hist[7, 3]), (1023, 1023))
        self.assertEqual(saturated, (1 << 2) | (1 << 7))
        self.assertEqual((totals[2], totals[7]), (1024, 1100))

    def test_event_by_event(self):
        # Apply the gate and the saturating increment one event at a time, as the text reads
        rng = np.random.default_rng(5)
        cfg = lm.Config(gate_start=300, bin_shift=3, chan_enable=0x7FFE)
        events = [(int(c), int(k)) for c, k in zip(rng.integers(0, 16, 30000),
                                                    rng.integers(0, 16384, 30000))]
        events += [(5, 300 + 8 * 17 + 3)] * 1500 + [(6, 299)] * 10
        counts = np.zeros((16, 1024), dtype=np.int64)
        totals = [0] * 16
        saturated = taken = 0
        for channel, code in events:
            diff = code - 300
            if not (0x7FFE >> channel) & 1 or diff < 0 or diff >> 3 > 1023:
                continue
            taken += 1
            totals[channel] += 1
            if counts[channel, diff >> 3] == 1023:
                saturated |= 1 << channel
            else:
                counts[channel, diff >> 3] += 1
        hist, model_totals, model_saturated, model_taken, gated = lm.histogram(cfg, events)
        self.assertTrue(np.array_equal(hist, counts))
        self.assertEqual(list(model_totals), totals)
        self.assertEqual((model_saturated, model_taken, gated), (saturated, taken, len(events) - taken))
        self.assertEqual(saturated, 1 << 5)

    def test_total_saturates(self):
        cfg = lm.Config()
        events = [(3, k % 1024) for k in range((1 << 20) + 5)]
        _, totals, _, taken, _ = lm.histogram(cfg, events)
        self.assertEqual(totals[3], 1048575)
        self.assertEqual(taken, (1 << 20) + 5)


class FilterTests(Group):
    def test_single_count(self):
        hist = np.zeros((1, lm.BINS), dtype=np.int64)
        hist[0, 10] = 1
        filtered = lm.matched_filter([1, 2, 3, 4, 5, 6, 7], hist)[0]
        self.assertEqual([int(filtered[b + 1]) for b in range(6, 15)], [0, 7, 6, 5, 4, 3, 2, 1, 0])

    def test_edges(self):
        hist = np.zeros((1, lm.BINS), dtype=np.int64)
        hist[0, 0] = 1
        hist[0, 1023] = 2
        filtered = lm.matched_filter([1, 2, 3, 4, 5, 6, 7], hist)[0]
        self.assertEqual(filtered.shape, (1026,))
        self.assertEqual(filtered[0], 5)
        self.assertEqual(filtered[1], 4)
        self.assertEqual(filtered[1024], 8)
        self.assertEqual(filtered[1025], 6)

    def test_largest_value(self):
        hist = np.full((1, lm.BINS), 1023, dtype=np.int64)
        filtered = lm.matched_filter([255] * 7, hist)[0]
        self.assertEqual(filtered[500], 1826055)
        self.assertLess(int(filtered.max()), 1 << 21)


class ThresholdTests(Group):
    def test_threshold(self):
        cfg = lm.Config(weight=[1, 2, 3, 4, 5, 6, 7], thr_k=40, thr_floor=7)
        # a = 62, A = 1736 >> 6 = 27, root 5, (40 * 5) >> 4 = 12
        self.assertEqual(lm.threshold(cfg, 1000), 46)

    def test_root_at_square(self):
        cfg = lm.Config(weight=[0, 0, 0, 36, 0, 0, 0], thr_k=255, thr_floor=0)
        # a = 64 gives A = 36 and root 6, a = 63 gives A = 35 and root 5
        self.assertEqual(lm.threshold(cfg, 1024), 36 + 95)
        self.assertEqual(lm.threshold(cfg, 1010), 35 + 79)

    def test_no_ambient(self):
        cfg = lm.Config(weight=[255] * 7, thr_k=255, thr_floor=9)
        self.assertEqual(lm.threshold(cfg, 15), 9)


class PeakTests(Group):
    def test_local_maximum_rule(self):
        filtered = filtered_with({
            4: 1, 5: 3, 6: 2,
            9: 1, 10: 5, 11: 5, 12: 5, 13: 2,
            19: 1, 20: 4, 21: 4, 22: 6,
            29: 7, 30: 7, 31: 1,
        })
        # A plateau reports its first bin, also where it rises again (20)
        self.assertEqual(lm.find_returns(filtered, 0, 4), [(29, 0), (22, 1), (10, 2), (20, 3)])
        found = sorted(b for b, _ in lm.find_returns(filtered, 0, 8))
        self.assertEqual(found, [5, 10, 20, 22, 29])

    def test_threshold_is_strict(self):
        filtered = filtered_with({100: 50, 200: 51})
        self.assertEqual(lm.find_returns(filtered, 50, 4), [(200, 0)])

    def test_edges(self):
        filtered = filtered_with({-1: 0, 0: 9, 1: 9, 2: 3, 1023: 8, 1024: 8})
        self.assertEqual(sorted(lm.find_returns(filtered, 0, 4)), [(0, 0), (1023, 1)])
        filtered = filtered_with({-1: 9, 0: 9, 1: 3})
        self.assertEqual(lm.find_returns(filtered, 0, 4), [])

    def test_ranking(self):
        filtered = filtered_with({100: 5, 200: 9, 300: 7, 400: 9, 500: 3})
        self.assertEqual(lm.find_returns(filtered, 0, 3), [(200, 0), (400, 1), (300, 2)])
        self.assertEqual(lm.find_returns(filtered, 0, 1), [(200, 0)])
        self.assertEqual(lm.find_returns(filtered, 4, 4), [(200, 0), (400, 1), (300, 2), (100, 3)])

    def test_column_returns_in_bin_order(self):
        cfg = spike_config(num_returns=3)
        events = [(0, 100)] * 5 + [(0, 200)] * 9 + [(0, 300)] * 7 + [(0, 400)] * 9 + [(0, 500)] * 3
        result = lm.process_column(cfg, column_of(events))
        fields = [lm.decode_point(p) for p in result.points]
        self.assertEqual([(f["bin"], f["rank"]) for f in fields], [(200, 0), (300, 2), (400, 1)])
        self.assertEqual([f["subbin"] for f in fields], [32, 32, 32])
        self.assertEqual(lm.decode_column(result.column_record)["points"], 3)

    def test_channel_order(self):
        cfg = spike_config()
        events = [(9, 40)] * 3 + [(2, 70)] * 3 + [(2, 10)] * 4 + [(15, 5)] * 2
        result = lm.process_column(cfg, column_of(events))
        fields = [lm.decode_point(p) for p in result.points]
        self.assertEqual([(f["channel"], f["bin"]) for f in fields], [(2, 10), (2, 70), (9, 40), (15, 5)])

    def test_no_peak(self):
        cfg = spike_config(thr_floor=100)
        result = lm.process_column(cfg, column_of([(1, 7)] * 20))
        self.assertEqual(result.points, [])
        self.assertEqual(lm.decode_column(result.column_record)["points"], 0)


class SubbinTests(Group):
    def test_formula(self):
        self.assertEqual(lm.subbin(9, 9), 32)
        self.assertEqual(lm.subbin(1, 0), 64)
        self.assertEqual(lm.subbin(1000, 0), 64)
        self.assertEqual(lm.subbin(3, 1), 48)
        self.assertEqual(lm.subbin(1, 3), 16)
        self.assertEqual(lm.subbin(5, 2), 46)
        self.assertEqual(lm.subbin(1, 1000000), 0)


class RangeTests(Group):
    def test_range(self):
        cfg = lm.Config(gate_start=100, bin_shift=1, range_scale=65536)
        # t = 6400 + (672 << 1) = 7744, one millimetre a TDC unit
        self.assertEqual(lm.range_mm(cfg, 0, 10, 32), (121, False))
        self.assertEqual(lm.range_mm(cfg, 0, 10, 0), (120, False))
        cfg.range_offset[0] = -5
        self.assertEqual(lm.range_mm(cfg, 0, 10, 32), (126, False))
        cfg.range_offset[0] = 200
        self.assertEqual(lm.range_mm(cfg, 0, 10, 32), (0, True))
        cfg.range_offset[0] = 121
        self.assertEqual(lm.range_mm(cfg, 0, 10, 32), (0, False))

    def test_range_floor(self):
        cfg = lm.Config(gate_start=0, bin_shift=0, range_scale=1)
        self.assertEqual(lm.range_mm(cfg, 0, 1023, 64), (0, False))
        cfg = lm.Config(gate_start=0, bin_shift=0, range_scale=3 << 16)
        # t = 64 * 5 + 40 = 360, 360 * 3 / 64 = 16.875
        self.assertEqual(lm.range_mm(cfg, 0, 5, 40), (16, False))

    def test_range_clamp_high(self):
        cfg = lm.Config(gate_start=16383, bin_shift=0, range_scale=1 << 20)
        # t = 1048512 + 60 = 1048572, range t >> 2
        self.assertEqual(lm.range_mm(cfg, 0, 0, 60), (262143, False))
        self.assertEqual(lm.range_mm(cfg, 0, 0, 64), (262143, True))
        cfg = lm.Config(gate_start=16383, bin_shift=3, range_scale=(1 << 24) - 1)
        self.assertEqual(lm.range_mm(cfg, 0, 1023, 64), (262143, True))


class SineTests(Group):
    def test_table(self):
        table = lm.sine_table()
        self.assertEqual(len(table), 1025)
        self.assertEqual(table[0], 0)
        self.assertEqual(table[1], 50)
        self.assertEqual(table[256], 12540)
        self.assertEqual(table[512], 23170)
        self.assertEqual(table[768], 30274)
        self.assertEqual(table[1023], 32767)
        self.assertEqual(table[1024], 32767)

    def test_rounding_margin(self):
        # Every value must sit clear of a rounding boundary, so double precision decides it
        for k in range(1025):
            value = 32768 * math.sin(2 * math.pi * k / 4096) + 0.5
            if k not in (0, 1024):
                self.assertGreater(abs(value - round(value)), 1e-6, k)

    def test_quadrants(self):
        cases = {0: 0, 1: 50, 512: 23170, 1024: 32767, 1025: 32767, 1280: 30274, 1536: 23170,
                 2048: 0, 2049: -50, 2560: -23170, 3072: -32767, 3073: -32767, 3584: -23170,
                 4095: -50}
        for code, value in cases.items():
            self.assertEqual(lm.sine(code), value, code)
        self.assertEqual(lm.cosine(0), 32767)
        self.assertEqual(lm.cosine(1024), 0)
        self.assertEqual(lm.cosine(2048), -32767)
        self.assertEqual(lm.cosine(3072), 0)
        self.assertEqual(lm.cosine(4095), 32767)
        self.assertEqual(lm.cosine(3584), 23170)


class CoordinateTests(Group):
    def test_floor(self):
        cfg = lm.Config()
        cfg.cos_el[0] = 16384
        cfg.sin_el[0] = -16384
        # hz = 500, x = 500 * 32767 / 32768 = 499.98
        self.assertEqual(lm.coordinates(cfg, 0, 0, 1000), (499, 0, -500, False))
        self.assertEqual(lm.coordinates(cfg, 0, 2048, 1000), (-500, 0, -500, False))
        self.assertEqual(lm.coordinates(cfg, 0, 1024, 1000), (0, 499, -500, False))

    def test_azimuth_offset_wraps(self):
        cfg = lm.Config()
        cfg.cos_el[5] = 32767
        cfg.az_offset[5] = 100
        # Code (4000 + 100) mod 4096 = 4, sin 201, cos 32767
        x, y, z, clipped = lm.coordinates(cfg, 5, 4000, 32768)
        self.assertEqual(lm.sine(4), 201)
        self.assertEqual((x, y, z, clipped), (32766, 200, 0, False))

    def test_saturation(self):
        cfg = lm.Config()
        cfg.cos_el[0] = 32767
        cfg.sin_el[0] = -32768
        x, y, z, clipped = lm.coordinates(cfg, 0, 0, 262143)
        self.assertEqual((x, y, clipped), (32767, 0, True))
        cfg.out_shift = 3
        # x = 262127.0003 / 8, z = -262143 / 8 = -32767.875
        self.assertEqual(lm.coordinates(cfg, 0, 0, 262143), (32765, 0, -32768, False))
        cfg.out_shift = 2
        self.assertEqual(lm.coordinates(cfg, 0, 0, 262143)[2:], (-32768, True))


class RecordTests(Group):
    def test_point_packing(self):
        rec = lm.pack_point(-2, 0x1234, -32768, 0xABCD, 0x3FFFF, 10, 3, 0x5A5A, 1023, 64, 1, 0, 1)
        self.assertEqual(rec & ((1 << 64) - 1), 0xABCD_8000_1234_FFFE)
        self.assertEqual(rec >> 64, 0x0B03_FF5A_5AEB_FFFF)
        fields = lm.decode_point(rec)
        self.assertEqual((fields["x"], fields["z"], fields["bin"], fields["subbin"]), (-2, -32768, 1023, 64))
        self.assertEqual(lm.record_type(rec), 0)

    def test_column_packing(self):
        rec = lm.pack_column(0xBEEF, 0xFFF, 0x1234, 64, 0x8001, 0xFFFF)
        self.assertEqual(rec & ((1 << 64) - 1), 0x0040_1234_0FFF_BEEF)
        self.assertEqual(rec >> 64, 0x4000_0000_FFFF_8001)
        self.assertEqual(lm.record_type(rec), 1)

    def test_hand_worked_column(self):
        cfg = lm.Config(gate_start=1000, bin_shift=0, weight=[0, 0, 1, 2, 1, 0, 0], thr_floor=5,
                        range_scale=4 << 16)
        cfg.range_offset[6] = 2
        cfg.cos_el[6] = 16384
        cfg.sin_el[6] = 8192
        events = [(6, 1049)] * 10 + [(6, 1050)] * 20 + [(6, 1051)] * 14
        result = lm.process_column(cfg, column_of(events, number=7, azimuth=1024, shots=33), 70000)

        # f[49] = 40, f[50] = 64, f[51] = 48, so p = 24, q = 16 and u = 3112 // 80 = 38
        self.assertEqual(result.filtered[6, 50:53].tolist(), [40, 64, 48])
        self.assertEqual(result.thresholds[6], 5)
        self.assertEqual(len(result.points), 1)
        fields = lm.decode_point(result.points[0])

        # t = 64000 + 3238 = 67238, range (67238 >> 4) - 2 = 4200, hz = 2100, az code 1024
        expected = {"x": 0, "y": 2099, "z": 1050, "intensity": 1278, "range": 4200, "channel": 6,
                    "rank": 0, "ambient": 2, "bin": 50, "subbin": 38, "saturated": 0,
                    "range_clipped": 0, "coord_clipped": 0, "zero": 0, "type": 0}
        self.assertEqual(fields, expected)
        column = lm.decode_column(result.column_record)
        self.assertEqual((column["number"], column["azimuth"], column["shots"], column["points"],
                          column["saturated"], column["dropped"], column["type"]),
                         (7, 1024, 33, 1, 0, 65535, 1))

    def test_intensity_floor_and_saturated_flag(self):
        cfg = spike_config()
        events = [(3, 8)] * 1030 + [(3, 600 + k % 400) for k in range(15000)]
        result = lm.process_column(cfg, column_of(events))
        # total 16030, a = 1001, h = 1023 gives 65472 - 1001
        fields = [lm.decode_point(p) for p in result.points if lm.decode_point(p)["bin"] == 8][0]
        self.assertEqual((fields["ambient"], fields["intensity"], fields["saturated"]), (1001, 64471, 1))
        cfg = spike_config(thr_floor=0)
        result = lm.process_column(cfg, column_of([(4, 5)] + [(4, 100)] * 40))
        low = [lm.decode_point(p) for p in result.points if lm.decode_point(p)["bin"] == 5][0]
        # total 41, a = 2, h = 1 gives 64 - 2
        self.assertEqual(low["intensity"], 62)
        self.assertEqual(lm.decode_column(result.column_record)["saturated"], 0)


class SceneTests(Group):
    def test_beat_stream(self):
        cfg = scenes.sensor_config(1.0)
        rng = np.random.default_rng(11)
        beats, truth = scenes.render("walls", rng, cfg, 3, shots=60, ambient=1.0)
        self.assertEqual(beats[0][1], lm.COLUMN)
        self.assertTrue(all(gap >= 0 for gap, _, _ in beats))
        self.assertTrue(all(length >= 4160 for length in scenes.column_lengths(beats)))
        columns = lm.split_columns(scenes.strip_gaps(beats))
        self.assertEqual([c.shots for c in columns], [60, 60, 60])
        self.assertEqual([c.azimuth for c in columns], [0, 2, 4])
        self.assertEqual(len(truth), 3)
        self.assertTrue(all(len(t) == 16 for t in truth))

        # Events of one lane within a shot come in time order
        for lane in range(lm.LANES):
            previous = -1
            for _, kind, data in beats:
                if kind == lm.SHOT:
                    previous = -1
                elif kind == lm.EVENTS:
                    slot = (data >> (17 * lane)) & 0x1FFFF
                    if slot >> 16:
                        self.assertGreaterEqual(slot & 0x3FFF, previous)
                        previous = slot & 0x3FFF
        say(f"3 columns, {len(beats)} beats, lengths {scenes.column_lengths(beats)}")

    def test_budget_enforced(self):
        cfg = scenes.sensor_config(1.0)
        with self.assertRaises(ValueError):
            scenes.render("ground", np.random.default_rng(1), cfg, 1, ambient=2.0, column_cycles=4160)

    def test_dense_columns(self):
        cfg = scenes.sensor_config(0.5)
        beats, _ = scenes.render("ground", np.random.default_rng(2), cfg, 2, shots=20,
                                 ambient=0.2, dense=True)
        self.assertTrue(all(gap == 0 for gap, _, _ in beats))
        self.assertEqual(beats[-2][1], lm.EVENTS)

    def test_range_inverse(self):
        cfg = scenes.sensor_config(1.0)
        # The centre of bin b in TDC units gives back range through the range formula
        for channel, b in ((0, 100), (7, 517), (15, 1000)):
            tdc = cfg.gate_start + (b + 0.5) * (1 << cfg.bin_shift)
            distance = tdc * cfg.range_scale / 65536 - cfg.range_offset[channel]
            self.assertAlmostEqual(scenes.bin_of_range(cfg, channel, distance), b, places=9)
            self.assertAlmostEqual(lm.range_mm(cfg, channel, b, 32)[0], distance, delta=1.0)


class CheckTests(Group):
    def test_find_peaks_check_catches_a_bad_return(self):
        cfg = scenes.sensor_config(1.0)
        beats, _ = scenes.render("boxes", np.random.default_rng(3), cfg, 1)
        result = lm.run(cfg, scenes.strip_gaps(beats))[0]
        self.assertEqual(detect.find_peaks_check(cfg, result), [])
        self.assertGreater(len(result.returns), 0)
        result.returns[0].bin += 1
        kinds = [m["kind"] for m in detect.find_peaks_check(cfg, result)]
        self.assertEqual(kinds, ["peaks"])
        result.returns[0].bin -= 1
        result.returns[0].subbin ^= 1
        self.assertEqual([m["kind"] for m in detect.find_peaks_check(cfg, result)], ["subbin"])
        result.filtered[0, 300] += 1
        self.assertIn("filter", [m["kind"] for m in detect.find_peaks_check(cfg, result)])

    def test_rising_plateau_is_a_peak(self):
        cfg = spike_config()
        events = [(1, 20)] * 4 + [(1, 21)] * 4 + [(1, 22)] * 6
        result = lm.process_column(cfg, column_of(events))
        self.assertEqual([(r.bin, r.rank) for r in result.returns], [(20, 1), (22, 0)])
        self.assertEqual(detect.find_peaks_check(cfg, result), [])

    def test_score_catches_errors(self):
        cfg = scenes.sensor_config(1.0)
        truth = [[[] for _ in range(16)]]
        truth[0][3] = [scenes.TrueReturn(10000.0, 100.0, 500)]
        good = lm.pack_point(0, 0, 0, 0, 0, 3, 0, 0, 100, 40, 0, 0, 0)
        shifted = lm.pack_point(0, 0, 0, 0, 0, 3, 0, 0, 100, 56, 0, 0, 0)
        ghost = lm.pack_point(0, 0, 0, 0, 0, 9, 0, 0, 700, 32, 0, 0, 0)
        result = detect.score(cfg, [[good]], truth)
        self.assertEqual((result["detection_rate"], result["within_share"], result["false_share"]),
                         (1.0, 1.0, 0.0))
        self.assertTrue(result["meets"])
        result = detect.score(cfg, [[shifted, ghost]], truth)
        self.assertEqual((result["within_share"], result["false_channels"]), (0.0, 1))
        self.assertFalse(result["meets"])
        self.assertFalse(detect.score(cfg, [[]], truth)["meets"])
        self.assertFalse(detect.score(cfg, [], truth)["meets"])


class DetectionTests(Group):
    COLUMNS = 12

    def measure(self, kind, sigma, seed, **options):
        cfg = scenes.sensor_config(sigma)
        start = time.time()
        beats, truth = scenes.render(kind, np.random.default_rng(seed), cfg, self.COLUMNS,
                                     sigma=sigma, **options)
        results = lm.run(cfg, scenes.strip_gaps(beats))
        mismatches = [m for r in results for m in detect.find_peaks_check(cfg, r)]
        result = detect.score(cfg, [r.records for r in results], truth, sigma=sigma)
        say(f"{kind:6} sigma {sigma:3.1f} {detect.format_score(result)}, "
            f"{len(mismatches)} find_peaks mismatches, {time.time() - start:.1f} s")
        return result, mismatches

    def test_scenes_meet_the_detection_target(self):
        seed = 20
        for kind in ("ground", "boxes", "walls"):
            for sigma in (0.5, 1.0, 2.0):
                seed += 1
                with self.subTest(kind=kind, sigma=sigma):
                    result, mismatches = self.measure(kind, sigma, seed, ambient=2.0)
                    self.assertEqual(mismatches, [])
                    self.assertGreater(result["targets"], 50)
                    self.assertTrue(result["meets"])

    def test_target_at_200_photons_and_sigma_2(self):
        # The spread of any range estimate is at least sigma over the root of the photon count,
        # 0.14 bin here, so no more than about 92 % of ranges can fall within 1/4 bin
        say("known issue: the 1/4 bin figure at sigma 2 and 200 photons")
        result, mismatches = self.measure("ground", 2.0, 40, ambient=2.0, photons=(220, 220))

        # Hold every other figure of the scene to its target
        self.assertEqual(mismatches, [])
        self.assertGreater(result["targets"], 50)
        self.assertFalse(result["missing_columns"])
        self.assertGreaterEqual(result["detection_rate"], detect.DETECTION_TARGET)
        self.assertLessEqual(result["false_share"], detect.FALSE_TARGET)

        # Accept a miss of the named figure alone. Its pass fails, so that the listing goes.
        self.assertLess(result["within_share"], detect.PRECISION_TARGET,
                        "the listed miss of range within 1/4 bin passed, so clear its listing")
        say(f"KNOWN-FAIL range within 1/4 bin: {result['within_share']:.4f}, "
            f"target {detect.PRECISION_TARGET}")


if __name__ == "__main__":
    unittest.main(verbosity=2)
