# Tychy-FPS model self-tests

import time
import unittest

import numpy as np

from . import fps_model as fm
from . import independent, scenes


def say(text):
    print(f"  {text}", flush=True)


class Group(unittest.TestCase):
    @classmethod
    def setUpClass(cls):
        print(f"\nmodel: {cls.__name__}", flush=True)


def job_for(points, mode, **fields):
    values = dict(mode=mode, count=len(points), stride=8, in_addr=0x1000, vox_addr=0x2000,
                  smp_addr=0x3000)
    values.update(fields)
    return fm.FpsJob(**values)


def points_of(rows):
    return np.array(rows, dtype=np.int64).reshape(-1, 3)


class JobCheckTests(Group):
    def good(self, mode, count=100, **fields):
        values = dict(mode=mode, stride=8, count=count, start_index=0, samples=1,
                      in_addr=0x10, vox_addr=0x20, smp_addr=0x30)
        values.update(fields)
        return fm.FpsJob(**values)

    def test_good_jobs(self):
        self.assertTrue(fm.check_job(self.good(fm.VOXEL, count=fm.MAX_POINTS)))
        self.assertTrue(fm.check_job(self.good(fm.SAMPLE, count=16384, start_index=16383,
                                               samples=16384, stride=16)))
        self.assertTrue(fm.check_job(self.good(fm.VOXEL_SAMPLE, count=fm.MAX_POINTS,
                                               start_index=fm.MAX_POINTS - 1,
                                               samples=fm.MAX_POINTS)))
        say("boundary jobs of all three modes pass")

    def test_each_check(self):
        cases = [
            ("mode", self.good(3)),
            ("stride", self.good(fm.VOXEL, stride=4)),
            ("stride", self.good(fm.VOXEL, stride=12)),
            ("stride", self.good(fm.SAMPLE, stride=32)),
            ("count", self.good(fm.VOXEL, count=0)),
            ("count", self.good(fm.VOXEL, count=fm.MAX_POINTS + 1)),
            ("count", self.good(fm.SAMPLE, count=16385)),
            ("start_index", self.good(fm.SAMPLE, start_index=100)),
            ("start_index", self.good(fm.VOXEL_SAMPLE, start_index=0xFFFFFFFF)),
            ("samples", self.good(fm.SAMPLE, samples=0)),
            ("samples", self.good(fm.VOXEL_SAMPLE, samples=101)),
            ("in_addr", self.good(fm.VOXEL, in_addr=0x18)),
            ("vox_addr", self.good(fm.VOXEL, vox_addr=0x24)),
            ("vox_addr", self.good(fm.VOXEL_SAMPLE, vox_addr=0x21)),
            ("smp_addr", self.good(fm.SAMPLE, smp_addr=0x38)),
            ("smp_addr", self.good(fm.VOXEL_SAMPLE, smp_addr=0x3F)),
        ]
        for name, job in cases:
            self.assertEqual(fm.job_failures(job), [name], job)
            self.assertFalse(fm.check_job(job))
        say(f"{len(cases)} jobs fail exactly their own check")

    def test_unused_fields_unchecked(self):
        self.assertTrue(fm.check_job(self.good(fm.VOXEL, smp_addr=0x7, start_index=500,
                                               samples=0)))
        self.assertTrue(fm.check_job(self.good(fm.SAMPLE, vox_addr=0x9)))
        self.assertTrue(fm.check_job(self.good(fm.VOXEL, count=16385)))
        say("addresses and counts a mode does not use are not checked")

    def test_register_widths(self):
        job = fm.FpsJob(mode=6, mean=3, edge=0x1F, stride=0x110, count=5,
                        in_addr=(1 << 44) | 0x12_3456_7890, vox_addr=0xFF_0000_0010)
        held = job.held()
        self.assertEqual((held.mode, held.mean, held.edge, held.stride), (2, 1, 15, 16))
        self.assertEqual(held.in_addr, 0x12_3456_7890)
        writes = dict(job.register_writes())
        self.assertEqual(writes[fm.REG_MODE], 0x0010_0F12)
        self.assertEqual(writes[fm.REG_IN_ADDR_LO], 0x3456_7890)
        self.assertEqual(writes[fm.REG_IN_ADDR_HI], 0x12)
        self.assertEqual(writes[fm.REG_VOX_ADDR_HI], 0xFF)
        say("fields are cut to their register widths")

    def test_bad_job_result(self):
        job = self.good(fm.VOXEL_SAMPLE, count=3, start_index=3, samples=1)
        result = fm.run_job(np.zeros((3, 3), dtype=np.int64), job)
        self.assertEqual(result.error, fm.ERR_BAD_JOB)
        self.assertEqual(result.registers, {fm.REG_RES_VOXELS: 0, fm.REG_RES_SAMPLES: 0,
                                            fm.REG_RES_FLAGS: 0})
        self.assertEqual(result.counters, {name: 0 for name in fm.EXACT_COUNTERS})
        self.assertEqual(result.status(), fm.ERR_BAD_JOB << 8)
        self.assertEqual(result.irq_status, fm.IRQ_ERROR)
        self.assertEqual(result.record_addresses(), {})
        say("BAD_JOB: zero results, zero counters, no record")


class HashTests(Group):
    def test_splitmix64(self):
        # First output of the published generator seeded with 0
        self.assertEqual(fm.splitmix64(0), 0xE220A8397B1DCDAF)
        self.assertEqual(fm.hash_rows(0)[0], 0xDAF)
        self.assertEqual(fm.hash_rows(1)[5], fm.splitmix64(69) & 0xFFF)
        say("splitmix64(0) and rows match")

    def test_bucket_is_xor_of_rows(self):
        rows = [fm.hash_rows(0), fm.hash_rows(1)]
        first, second = fm.buckets(points_of([[1, 0, 0], [3, 0, 0], [0, 0, 1], [-1, 0, 0],
                                              [0, 0x100, -32768]]))
        self.assertEqual(first[0], rows[0][0])
        self.assertEqual(first[1], rows[0][0] ^ rows[0][1])
        self.assertEqual(first[2], rows[0][32])
        whole = 0
        for bit in range(16):
            whole ^= rows[1][bit]
        self.assertEqual(second[3], whole)
        self.assertEqual(second[4], rows[1][24] ^ rows[1][47])
        say("buckets are the XOR of the rows of set key bits")

    def test_quantize_is_arithmetic(self):
        voxels = fm.quantize(points_of([[-1, -4, -5], [0, 3, 4], [-32768, 32767, 7]]), 2)
        self.assertEqual(voxels.tolist(), [[-1, -1, -2], [0, 0, 1], [-8192, 8191, 1]])
        self.assertEqual(fm.pack_keys(points_of([[-1, 2, -32768]]))[0], 0x8000_0002_FFFF)
        say("keys shift arithmetically and pack {z, y, x}")

    def test_placement_order(self):
        rng = np.random.default_rng(11)
        keys = np.array(scenes.colliding_keys(rng, 26), dtype=np.int64)
        first = fm.bucket_of(keys, 0)
        second = fm.bucket_of(keys, 1)
        self.assertEqual(len(set(first.tolist())), 1)
        self.assertEqual(len(set(second.tolist())), 1)
        placement = fm.place(keys)
        self.assertEqual(placement.table[:8].tolist(), [0, 1, 0, 1, 0, 1, 0, 1])
        self.assertEqual(placement.table[8:].tolist(), [fm.IN_STASH] * 16)
        self.assertTrue(placement.full)
        self.assertEqual(len(placement.table), 24)
        say("shared buckets: table 0 on ties, then the emptier, then 16 in the stash, then full")

    def test_emptier_bucket(self):
        # Three keys in one table 0 bucket push the next key sharing it to table 1
        rng = np.random.default_rng(5)
        keys = np.array(scenes.colliding_keys(rng, 2), dtype=np.int64)
        placement = fm.place(keys)
        self.assertEqual(placement.table.tolist(), [0, 1])
        self.assertEqual(placement.stash, 0)
        say("second key of a bucket pair goes to table 1")

    def test_bucket_overflow_scene(self):
        rng = np.random.default_rng(3)
        scene = scenes.bucket_overflow(rng)
        result = fm.run_job(scene.points, scene.job)
        self.assertEqual(result.error, fm.ERR_VOXEL_FULL)
        self.assertEqual(result.placement.stash, fm.STASH)
        # The 25th shared key opens at 100 filler points plus two points each for 24 keys
        self.assertEqual(result.full_index, 100 + 2 * 24)
        self.assertEqual(result.voxels, 100 + 24)
        self.assertEqual(result.registers[fm.REG_RES_VOXELS], 0)
        self.assertEqual(result.counters["CNT_WR_BEATS"], 0)
        self.assertIsNone(result.counters["CNT_POINTS"])
        self.assertEqual(result.counter_bounds["CNT_POINTS"], (149, len(scene.points)))
        say(f"bucket overflow: VOXEL_FULL at point {result.full_index}")

    def test_capacity(self):
        for seed in range(3):
            rng = np.random.default_rng(100 + seed)
            scene = scenes.capacity(rng)
            result = fm.run_job(scene.points, scene.job)
            self.assertEqual(result.error, fm.ERR_NONE)
            self.assertEqual(result.voxels, fm.MAX_VOXELS)
            say(f"seed {100 + seed}: 16,384 random voxels fit, stash {result.placement.stash}")

    def test_voxel_16385(self):
        rng = np.random.default_rng(7)
        scene = scenes.one_voxel_too_many(rng)
        points = np.concatenate([scene.points[:5], scene.points[:5], scene.points[5:]])
        job = job_for(points, fm.VOXEL)
        result = fm.run_job(points, job)
        self.assertEqual(result.error, fm.ERR_VOXEL_FULL)
        self.assertEqual(result.full_index, len(points) - 1)
        self.assertEqual(result.voxels, fm.MAX_VOXELS)
        self.assertTrue((result.slots[:-1] >= 0).all())
        self.assertEqual(result.slots[-1], -1)
        say("the 16,385th voxel is VOXEL_FULL at its own point")


class VoxelTests(Group):
    def test_first_appearance(self):
        points = points_of([[5, 5, 5], [-1, 0, 0], [6, 7, 4], [-4, 3, 2], [0, 0, 0], [9, 9, 9]])
        result = fm.run_job(points, job_for(points, fm.VOXEL, edge=2))
        self.assertEqual(result.slots.tolist(), [0, 1, 0, 1, 2, 3])
        self.assertEqual(result.voxel_counts.tolist(), [2, 2, 1, 1])
        self.assertEqual(result.voxel_first.tolist(), [0, 1, 4, 5])
        self.assertEqual(result.representatives.tolist(),
                         [[5, 5, 5], [-1, 0, 0], [0, 0, 0], [9, 9, 9]])
        say("slots in first-appearance order, FIRST keeps the opening point")

    def test_mean_rounding(self):
        points = points_of([
            [1, 2, -3], [2, 3, -2],
            [-8, -8, 0], [-7, -8, 1], [-7, -7, 1],
            [100, -100, 40], [101, -101, 41], [101, -99, 43], [100, -100, 40],
        ])
        result = fm.run_job(points, job_for(points, fm.VOXEL, edge=3, mean=1))
        # Means 1.5, 2.5, -2.5, then -22/3, -23/3, 2/3, then 100.5, -100, 41
        self.assertEqual(result.representatives.tolist(),
                         [[2, 3, -2], [-7, -8, 1], [101, -100, 41]])
        self.assertEqual(result.voxel_counts.tolist(), [2, 3, 4])
        say("MEAN rounds halves up, on both sides of zero")

    def test_mean_extremes(self):
        points = points_of([[-32768, 32767, -32768]] * 3 + [[-32767, 32767, -32768]])
        result = fm.run_job(points, job_for(points, fm.VOXEL, edge=15, mean=1))
        self.assertEqual(result.representatives.tolist(), [[-32768, 32767, -32768]])
        self.assertEqual(result.voxel_keys.tolist(), [0xFFFF_0000_FFFF])
        say("MEAN at the int16 ends stays in range")

    def test_voxel_record_packing(self):
        records = fm.voxel_records(points_of([[-2, 0x1234, -32768]]), np.array([5]),
                                   np.array([0xABCDE]))
        self.assertEqual(bytes(records[0]).hex(), "feff3412" "00800000" "05000000" "debc0a00")
        say("voxel record: x, y, z, zero, count, first index")

    def test_fps01_full_count(self):
        rng = np.random.default_rng(1)
        scene = scenes.one_voxel_full_count(rng)
        start = time.time()
        result = fm.run_job(scene.points, scene.job)
        grouping = independent.group(scene.points, scene.job.edge)
        self.assertEqual(result.voxels, 1)
        self.assertEqual(result.voxel_counts.tolist(), [fm.MAX_POINTS])
        self.assertEqual(result.voxel_first.tolist(), [0])
        self.assertEqual(result.representatives.tolist(), grouping.means.tolist())
        record = fm.unpack_voxel_records(result.vox_records)[0]
        self.assertEqual(int(record["count"]), fm.MAX_POINTS)
        self.assertEqual(result.counters["CNT_RD_BEATS"], (fm.MAX_POINTS * 8 + 15) // 16)
        say(f"2^20 - 1 points in one voxel: mean {grouping.means[0].tolist()}, "
            f"{time.time() - start:.1f} s")


class SampleTests(Group):
    def test_ties_take_lowest_index(self):
        points = points_of([[0, 0, 0], [10, 0, 0], [-10, 0, 0], [0, 10, 0]])
        result = fm.run_job(points, job_for(points, fm.SAMPLE, start_index=0, samples=4))
        self.assertEqual(result.sample_indices.tolist(), [0, 1, 2, 3])
        self.assertEqual(result.sample_distances.tolist(), [fm.DIST_START, 100, 100, 100])
        say("equal distances: lowest index first")

    def test_farthest_and_update(self):
        points = points_of([[0, 0, 0], [3, 4, 0], [-6, 0, 0], [1, 1, 1]])
        result = fm.run_job(points, job_for(points, fm.SAMPLE, start_index=3, samples=4))
        # From 3 the distances are 3, 14 and 51, so 2 is next, and 97 from 2 leaves 14 for 1
        self.assertEqual(result.sample_indices.tolist(), [3, 2, 1, 0])
        self.assertEqual(result.sample_distances.tolist(), [fm.DIST_START, 51, 14, 3])
        say("distances keep their minimum over the samples")

    def test_identical_points(self):
        points = points_of([[7, -7, 7]] * 5)
        result = fm.run_job(points, job_for(points, fm.SAMPLE, start_index=2, samples=5))
        self.assertEqual(result.sample_indices.tolist(), [2, 0, 1, 3, 4])
        records = fm.unpack_sample_records(result.smp_records)
        self.assertEqual(records["distance"].tolist(), [0xFFFFFFFF, 0, 0, 0, 0])
        say("identical points: distinct indices at distance 0")

    def test_saturation(self):
        pairs = [
            ([[-32768, -32768, -32768], [32767, 32767, 32767]], 3 * 65535 ** 2, 0xFFFFFFFF),
            ([[-32768, 0, 0], [32767, 0, 0]], 65535 ** 2, 65535 ** 2),
        ]
        for rows, exact, saturated in pairs:
            run = points_of(rows)
            result = fm.run_job(run, job_for(run, fm.SAMPLE, start_index=0, samples=2))
            self.assertEqual(int(result.sample_distances[1]), exact)
            self.assertEqual(int(fm.unpack_sample_records(result.smp_records)["distance"][1]),
                             saturated)
        # Check 65,535^2 + 363^2, which passes 2^32 - 1 by 699, and 362^2, which stays below
        near = points_of([[-32768, 0, 0], [32767, 363, 0]])
        result = fm.run_job(near, job_for(near, fm.SAMPLE, samples=2))
        self.assertEqual(int(result.sample_distances[1]), 4294967994)
        self.assertEqual(int(fm.unpack_sample_records(result.smp_records)["distance"][1]),
                         0xFFFFFFFF)
        near[1, 1] = 362
        result = fm.run_job(near, job_for(near, fm.SAMPLE, samples=2))
        self.assertEqual(int(fm.unpack_sample_records(result.smp_records)["distance"][1]),
                         4294967269)
        say("distances above 2^32 - 1 saturate, exact ones below it")

    def test_sample_record_packing(self):
        points = points_of([[1, -1, 300], [4, 3, 300]])
        result = fm.run_job(points, job_for(points, fm.SAMPLE, start_index=1, samples=2))
        self.assertEqual(bytes(result.smp_records[0]).hex(),
                         "04000300" "2c010000" "01000000" "ffffffff")
        self.assertEqual(bytes(result.smp_records[1]).hex(),
                         "0100ffff" "2c010000" "00000000" "19000000")
        say("sample record: x, y, z, zero, index, distance")

    def test_short(self):
        points = points_of([[0, 0, 0], [1, 1, 1], [100, 0, 0], [101, 1, 0]])
        job = job_for(points, fm.VOXEL_SAMPLE, edge=4, mean=1, start_index=3, samples=4)
        result = fm.run_job(points, job)
        self.assertEqual(result.voxels, 2)
        self.assertEqual(result.samples, 2)
        self.assertTrue(result.short)
        self.assertEqual(result.start_slot, 1)
        self.assertEqual(result.sample_indices.tolist(), [1, 0])
        self.assertEqual(result.registers, {fm.REG_RES_VOXELS: 2, fm.REG_RES_SAMPLES: 2,
                                            fm.REG_RES_FLAGS: fm.FLAG_SHORT})
        self.assertEqual(result.counters, {"CNT_POINTS": 4, "CNT_RD_BEATS": 2,
                                           "CNT_WR_BEATS": 4})
        self.assertEqual(result.irq_status, fm.IRQ_DONE)
        say("M above V: V samples and SHORT, no error")

    def test_start_in_crowd(self):
        rng = np.random.default_rng(2)
        scene = scenes.start_in_crowd(rng)
        result = fm.run_job(scene.points, scene.job)
        crowd_slot = result.slots[scene.job.start_index]
        self.assertEqual(result.start_slot, crowd_slot)
        self.assertEqual(result.sample_indices[0], crowd_slot)
        self.assertLess(result.voxels, len(scene.points) // 10)
        self.assertGreater(result.voxel_counts[crowd_slot], 500)
        record = fm.unpack_sample_records(result.smp_records)[0]
        self.assertEqual(int(record["index"]), crowd_slot)
        self.assertEqual([int(record[a]) for a in "xyz"],
                         result.representatives[crowd_slot].tolist())
        say(f"S in a voxel of {result.voxel_counts[crowd_slot]} points starts at slot {crowd_slot}")

    def test_counters_and_strides(self):
        points = points_of([[0, 0, 0], [1, 2, 3], [4, 5, 6]])
        for stride, beats in ((8, 2), (16, 3)):
            result = fm.run_job(points, job_for(points, fm.SAMPLE, stride=stride, samples=3))
            self.assertEqual(result.counters["CNT_RD_BEATS"], beats)
            self.assertEqual(result.counters["CNT_WR_BEATS"], 3)
            self.assertEqual(result.registers[fm.REG_RES_VOXELS], 0)
        result = fm.run_job(points, job_for(points, fm.VOXEL, edge=1))
        self.assertEqual(result.registers[fm.REG_RES_SAMPLES], 0)
        self.assertEqual(result.counters["CNT_WR_BEATS"], 3)
        say("read beats ceil(N x stride / 16), one write beat a record")


class MemoryTests(Group):
    def test_points_round_trip(self):
        rng = np.random.default_rng(4)
        points = rng.integers(-32768, 32768, size=(37, 3))
        for stride in (8, 16):
            job = job_for(points, fm.VOXEL, stride=stride, in_addr=0xFF_FFFF_FF00)
            memory = fm.lay_points({}, points, job, rng)
            self.assertEqual(len(memory), fm.read_beats(37, stride))
            self.assertTrue(np.array_equal(fm.read_points(memory, job), points))
        self.assertIn(0, memory)
        say("points laid at both strides read back, wrapping at 2^40")

    def test_check_memory(self):
        rng = np.random.default_rng(6)
        points = rng.integers(-500, 500, size=(40, 3))
        job = job_for(points, fm.VOXEL_SAMPLE, edge=6, mean=1, samples=5)
        result = fm.run_job(points, job)
        before = fm.lay_points({}, points, job, rng)
        before[0x2000] = bytes(range(16))
        after = dict(before)
        after.update(result.record_writes())
        self.assertEqual(fm.check_memory(before, after, result), [])
        wrong = dict(after)
        wrong[0x3010] = bytes(16)
        self.assertEqual(len(fm.check_memory(before, wrong, result)), 1)
        stray = dict(after)
        stray[0x9000] = bytes([1] * 16)
        self.assertEqual(len(fm.check_memory(before, stray, result)), 1)
        partial = dict(before)
        partial[0x3000] = after[0x3000]
        self.assertEqual(fm.check_memory(before, partial, result, complete=False), [])
        self.assertEqual(len(fm.check_memory(before, partial, result, complete=True)),
                         result.voxels + result.samples - 1)
        say("memory check finds wrong, stray and missing records")

    def test_voxel_full_writes_nothing(self):
        rng = np.random.default_rng(8)
        scene = scenes.bucket_overflow(rng)
        result = fm.run_job(scene.points, scene.job)
        before = fm.lay_points({}, scene.points, scene.job, rng)
        self.assertEqual(fm.check_memory(before, dict(before), result), [])
        after = dict(before)
        after[scene.job.vox_addr] = bytes(result.vox_records[0])
        self.assertEqual(len(fm.check_memory(before, after, result, complete=False)), 1)
        say("VOXEL_FULL: even a correct voxel record counts as a stray write")

    def test_register_checks(self):
        points = points_of([[0, 0, 0], [1, 1, 1], [100, 0, 0]])
        result = fm.run_job(points, job_for(points, fm.VOXEL_SAMPLE, edge=4, samples=2))
        checks = {offset: (value, mask) for offset, value, mask in result.register_checks()}
        self.assertEqual(checks[fm.REG_STATUS], (0, 0xFFFFFFFD))
        self.assertEqual(checks[fm.REG_RES_VOXELS][0], 2)
        self.assertEqual(checks[fm.REG_RES_SAMPLES][0], 2)
        self.assertEqual(checks[fm.COUNTER_OFFSETS["CNT_POINTS"]][0], 3)
        self.assertEqual(checks[0x0A0][0], 2)
        self.assertEqual(checks[0x0A4][0], 4)
        full = fm.run_job(*self.overflow())
        checks = {offset: value for offset, value, _ in full.register_checks()}
        self.assertEqual(checks[fm.REG_STATUS], fm.ERR_VOXEL_FULL << 8)
        self.assertNotIn(fm.COUNTER_OFFSETS["CNT_POINTS"], checks)
        self.assertEqual(checks[fm.COUNTER_OFFSETS["CNT_WR_BEATS"]], 0)
        say("register checks: STATUS, results and the exact counters")

    def test_stopped_jobs(self):
        points = points_of([[0, 0, 0], [50, 0, 0], [0, 70, 0]])
        job = job_for(points, fm.VOXEL_SAMPLE, edge=3, samples=3)
        both = fm.stop_job(points, job, fm.ERR_WRITE, aborted=True)
        self.assertEqual(both.status(), (fm.ERR_WRITE << 8) | fm.STATUS_ABORTED)
        self.assertEqual(both.irq_status, fm.IRQ_ERROR)
        self.assertEqual(both.counter_bounds["CNT_WR_BEATS"], (0, 6))
        self.assertFalse(both.done)
        alone = fm.stop_job(points, job, aborted=True)
        self.assertEqual(alone.status(), fm.STATUS_ABORTED)
        self.assertEqual(alone.irq_status, 0)
        self.assertEqual(alone.registers[fm.REG_RES_VOXELS], 0)
        before = {}
        after = {job.vox_addr + 16: bytes(alone.vox_records[1])}
        self.assertEqual(fm.check_memory(before, after, alone), [])
        read = fm.stop_job(points, job, fm.ERR_READ)
        self.assertEqual(read.status(), fm.ERR_READ << 8)
        self.assertEqual(read.irq_status, fm.IRQ_ERROR)
        say("ABORT and bus errors: ERROR interrupt for any code, ABORTED beside it")

    def test_range_guard(self):
        points = points_of([[0, 0, 32768]])
        with self.assertRaises(ValueError):
            fm.run_job(points, job_for(points, fm.VOXEL))
        say("points outside int16 are refused")

    def overflow(self):
        scene = scenes.bucket_overflow(np.random.default_rng(9))
        return scene.points, scene.job


class IndependentTests(Group):
    def compare_grouping(self, points, edge, label):
        grouping = independent.group(points, edge)
        for mean in (0, 1):
            result = fm.run_job(points, job_for(points, fm.VOXEL, edge=edge, mean=mean))
            self.assertEqual(result.error, fm.ERR_NONE, label)
            self.assertTrue(np.array_equal(result.slots, grouping.inverse), label)
            self.assertTrue(np.array_equal(result.voxel_counts, grouping.counts), label)
            self.assertTrue(np.array_equal(result.voxel_first, grouping.first), label)
            expected = grouping.means if mean else grouping.first_points
            self.assertTrue(np.array_equal(result.representatives, expected), label)
            records = fm.unpack_voxel_records(result.vox_records)
            self.assertTrue(np.array_equal(records["count"], grouping.counts), label)
        return len(grouping.counts)

    def test_grouping_frames(self):
        for seed, edge in ((21, 6), (22, 7), (23, 8)):
            rng = np.random.default_rng(seed)
            start = time.time()
            points = scenes.frame(rng, points=120000)
            voxels = self.compare_grouping(points, edge, f"frame {seed}")
            say(f"frame of 120,000 points, E = {edge}: {voxels} voxels agree "
                f"({time.time() - start:.1f} s)")

    def test_grouping_directed(self):
        rng = np.random.default_rng(31)
        for scene in (scenes.corners(rng, 0), scenes.corners(rng, 15), scenes.mean_halves(rng),
                      scenes.one_voxel(rng), scenes.start_in_crowd(rng)):
            voxels = self.compare_grouping(scene.points, scene.job.edge, scene.name)
            say(f"{scene.name}: {voxels} voxels agree")
        for edge in (0, 3, 9, 15):
            points = rng.integers(-32768, 32768, size=(5000, 3))
            voxels = self.compare_grouping(points, edge, f"uniform E = {edge}")
            say(f"uniform points, E = {edge}: {voxels} voxels agree")

    def test_table_overflow(self):
        rng = np.random.default_rng(61)
        cases = [scenes.bucket_overflow(rng), scenes.one_voxel_too_many(rng), scenes.capacity(rng)]
        frame = scenes.frame(rng, points=60000)
        cases.append(scenes.Scene("frame_e4", frame, job_for(frame, fm.VOXEL, edge=4)))
        for scene in cases:
            start = time.time()
            result = fm.run_job(scene.points, scene.job)
            index, placed, stash = independent.table_overflow(scene.points, scene.job.edge)
            self.assertEqual(result.full_index, index, scene.name)
            self.assertEqual(result.voxels, placed, scene.name)
            self.assertEqual(result.placement.stash, stash, scene.name)
            say(f"{scene.name}: VOXEL_FULL at {index}, {placed} voxels, stash {stash} agree "
                f"({time.time() - start:.1f} s)")

    def test_fpsample_start_index(self):
        rng = np.random.default_rng(41)
        points = scenes.small_scene(rng, 300)
        for start in (0, 1, 150, 299):
            picks = independent.fpsample_indices(points, start, 10)
            self.assertEqual(int(picks[0]), start)
            self.assertEqual(len(set(picks.tolist())), 10)
        self.assertNotEqual(independent.fpsample_indices(points, 0, 5).tolist(),
                            independent.fpsample_indices(points, 299, 5).tolist())
        say("fpsample.fps_sampling honours start_idx")

    def test_fps04(self):
        points = points_of([[0, 0, 0], [4999, 100, 0], [5000, 0, 0]])
        model = fm.run_job(points, job_for(points, fm.SAMPLE, start_index=0, samples=3))
        other = independent.fpsample_indices(points, 0, 3)
        exact = independent.fps_float64(points, 0, 3)
        applies, reason = independent.fpsample_applies(points, 0, 3)
        self.assertEqual(model.sample_indices.tolist(), [0, 1, 2])
        self.assertEqual(model.sample_distances[1], 25000001)
        self.assertEqual(exact.indices.tolist(), [0, 1, 2])
        self.assertEqual(other.tolist(), [0, 2, 1])
        self.assertFalse(applies)
        say(f"FPS-04: model {model.sample_indices.tolist()}, float64 "
            f"{exact.indices.tolist()}, fpsample {other.tolist()}; excluded: {reason}")

        # Within the span limit the same shape ties in float32 only where it ties exactly
        small = points_of([[0, 0, 0], [999, 45, 0], [1000, 0, 0]])
        applies, reason = independent.fpsample_applies(small, 0, 3)
        self.assertTrue(applies, reason)
        self.assertEqual(independent.fpsample_indices(small, 0, 3).tolist(),
                         fm.sample(small, 0, 3).indices.tolist())
        tie = points_of([[0, 0, 0], [600, 800, 0], [1000, 0, 0]])
        applies, reason = independent.fpsample_applies(tie, 0, 3)
        self.assertFalse(applies)
        say(f"exact tie within the span excluded: {reason}")

    def test_fpsample_scenes(self):
        compared = 0
        skipped = []
        for seed in range(12):
            rng = np.random.default_rng(50 + seed)
            kind = ("cluster", "boxes", "ground")[seed % 3]
            points = scenes.small_scene(rng, int(rng.integers(500, 3000)), kind)
            start = int(rng.integers(0, len(points)))
            count = int(rng.integers(16, 160))
            applies, reason = independent.fpsample_applies(points, start, count)
            if not applies:
                skipped.append(f"seed {50 + seed}: {reason}")
                continue
            result = fm.run_job(points, job_for(points, fm.SAMPLE, start_index=start,
                                                samples=count))
            picks = independent.fpsample_indices(points, start, count)
            self.assertEqual(result.sample_indices.tolist(), picks.tolist(), f"seed {50 + seed}")
            compared += 1
        for line in skipped:
            say(f"not compared, {line}")
        say(f"SAMPLE: {compared} of 12 scenes equal to fpsample")
        self.assertGreaterEqual(compared, 6)

    def test_fpsample_voxel_sample(self):
        compared = 0
        for seed in range(6):
            rng = np.random.default_rng(70 + seed)
            points = scenes.small_scene(rng, 4000, ("cluster", "boxes")[seed % 2])
            job = job_for(points, fm.VOXEL_SAMPLE, edge=4, mean=seed % 2,
                          start_index=int(rng.integers(0, len(points))), samples=64)
            result = fm.run_job(points, job)
            applies, reason = independent.fpsample_applies(result.representatives,
                                                           result.start_slot, result.samples)
            if not applies:
                say(f"seed {70 + seed} not compared: {reason}")
                continue
            picks = independent.fpsample_indices(result.representatives, result.start_slot,
                                                 result.samples)
            self.assertEqual(result.sample_indices.tolist(), picks.tolist())
            compared += 1
        say(f"VOXEL_SAMPLE: {compared} of 6 scenes equal to fpsample")
        self.assertGreaterEqual(compared, 3)

    def test_float64_large(self):
        for seed, edge in ((81, 6), (82, 7)):
            rng = np.random.default_rng(seed)
            start = time.time()
            points = scenes.frame(rng, points=120000)
            job = job_for(points, fm.VOXEL_SAMPLE, edge=edge, mean=1,
                          start_index=int(rng.integers(0, len(points))), samples=256)
            result = fm.run_job(points, job)
            grouping = independent.group(points, edge)
            first = int(grouping.inverse[job.start_index])
            exact = independent.fps_float64(grouping.means, first, result.samples)
            self.assertEqual(result.sample_indices.tolist(), exact.indices.tolist())
            self.assertEqual(result.sample_distances[1:].tolist(),
                             exact.distances[1:].astype(np.int64).tolist())
            say(f"frame, E = {edge}: {result.samples} samples of {result.voxels} voxels equal "
                f"to float64 FPS ({time.time() - start:.1f} s)")

    def test_float64_full_store(self):
        rng = np.random.default_rng(91)
        scene = scenes.full_store(rng)
        start = time.time()
        result = fm.run_job(scene.points, scene.job)
        exact = independent.fps_float64(scene.points, scene.job.start_index, result.samples,
                                        top_two=False)
        self.assertEqual(result.sample_indices.tolist(), exact.indices.tolist())
        self.assertEqual(sorted(result.sample_indices.tolist()), list(range(fm.MAX_ENTRIES)))
        say(f"N = M = 16,384 equal to float64 FPS ({time.time() - start:.1f} s)")

    def test_float64_identical_and_odd(self):
        rng = np.random.default_rng(93)
        for scene in (scenes.identical(rng), scenes.odd_count(rng), scenes.corners(rng, 0)):
            result = fm.run_job(scene.points, scene.job)
            entries = result.entries
            exact = independent.fps_float64(entries, result.first_sample, result.samples)
            self.assertEqual(result.sample_indices.tolist(), exact.indices.tolist(), scene.name)
            self.assertEqual(len(set(result.sample_indices.tolist())), result.samples)
            say(f"{scene.name}: {result.samples} samples equal to float64 FPS")


class RandomTests(Group):
    def test_small_scenes(self):
        compared = 0
        start = time.time()
        for seed in range(60):
            rng = np.random.default_rng(1000 + seed)
            points = scenes.small_scene(rng, int(rng.integers(50, 1500)),
                                        ("cluster", "boxes", "ground")[seed % 3])
            if seed % 5 == 0:
                points = np.repeat(points[:rng.integers(1, 20)], rng.integers(1, 30), axis=0)
            mode = (fm.SAMPLE, fm.VOXEL_SAMPLE)[seed % 2]
            edge = int(rng.integers(0, 8))
            mean = int(rng.integers(0, 2))
            job = scenes.make_job(points, mode, rng, edge=edge, mean=mean,
                                  start=int(rng.integers(0, len(points))),
                                  samples=int(rng.integers(1, len(points) + 1)))
            result = fm.run_job(points, job)
            self.assertEqual(result.error, fm.ERR_NONE)
            entries = points
            first = job.start_index
            if mode == fm.VOXEL_SAMPLE:
                grouping = independent.group(points, edge)
                self.assertTrue(np.array_equal(grouping.counts, result.voxel_counts))
                self.assertTrue(np.array_equal(grouping.first, result.voxel_first))
                entries = grouping.means if mean else grouping.first_points
                self.assertTrue(np.array_equal(entries, result.representatives))
                first = int(grouping.inverse[job.start_index])
            exact = independent.fps_float64(entries, first, result.samples)
            self.assertEqual(exact.indices.tolist(), result.sample_indices.tolist(), seed)
            applies, _ = independent.fpsample_applies(entries, first, result.samples)
            if applies:
                picks = independent.fpsample_indices(entries, first, result.samples)
                self.assertEqual(picks.tolist(), result.sample_indices.tolist(), seed)
                compared += 1
        say(f"60 random scenes equal to the float64 FPS, {compared} also to fpsample "
            f"({time.time() - start:.1f} s)")
        self.assertGreater(compared, 10)

    def test_wide_scenes(self):
        for seed in range(20):
            rng = np.random.default_rng(2000 + seed)
            points = rng.integers(-32768, 32768, size=(int(rng.integers(2, 3000)), 3))
            job = scenes.make_job(points, fm.SAMPLE, rng, start=int(rng.integers(0, len(points))),
                                  samples=int(rng.integers(1, min(len(points), 300) + 1)))
            result = fm.run_job(points, job)
            exact = independent.fps_float64(points, job.start_index, result.samples,
                                            top_two=False)
            self.assertEqual(exact.indices.tolist(), result.sample_indices.tolist())
            self.assertEqual(exact.distances[1:].astype(np.int64).tolist(),
                             result.sample_distances[1:].tolist())
        say("20 full-range scenes: indices and exact distances equal to the float64 FPS")

    def test_collision_mixes(self):
        for seed in range(40):
            rng = np.random.default_rng(3000 + seed)
            parts = [scenes.random_voxels(rng, int(rng.integers(10, 3000)))]
            for _ in range(int(rng.integers(1, 4))):
                keys = scenes.colliding_keys(rng, int(rng.integers(2, 14)))
                parts.append(scenes.key_points(keys))
            points = np.concatenate([parts[i] for i in rng.permutation(len(parts))])
            if seed % 2:
                points = points[rng.permutation(len(points))]
            result = fm.run_job(points, scenes.make_job(points, fm.VOXEL, rng))
            expected = independent.table_overflow(points, 0)
            self.assertEqual((result.full_index, result.voxels, result.placement.stash), expected,
                             seed)
        say("40 mixes of random and colliding keys place alike")


if __name__ == "__main__":
    unittest.main()
