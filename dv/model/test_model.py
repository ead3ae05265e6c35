# Model self-tests

import io
import json
import os
import tempfile
import unittest
from contextlib import redirect_stdout

import ml_dtypes
import numpy as np
from scipy.spatial import cKDTree

from . import check_case, emulate, gen_case, scenes
from . import numerics as nx
from . import ty_model as tm
from .case import Plan
from .memimage import Memory
from .ring import Engine, signed32

HERE = os.path.dirname(os.path.abspath(__file__))
CASES = os.path.join(HERE, "..", "tests", "cases")


class HashTests(unittest.TestCase):
    def test_bank_is_coordinate_sum(self):
        rng = np.random.default_rng(1)
        for key in rng.integers(-32768, 32768, size=(200, 3)):
            vx, vy, vz = map(int, key)
            bank, row0, row1 = tm.hash_place(vx, vy, vz)
            self.assertEqual(bank, (vx + vy + vz) % 4)
            self.assertEqual(bank, ((vx & 0xFFFF) + (vy & 0xFFFF) + (vz & 0xFFFF)) & 3)
            self.assertTrue(0 <= row0 < 512 and 0 <= row1 < 512)

    def test_placement_examples(self):
        # Worked examples of the interface specification, Hash placement
        examples = [((1, 0, 0), 0x0000_0000_0001, 1, 1138, 1539),
                    ((1, 2, 3), 0x0003_0002_0001, 2, 2090, 2791),
                    ((-1, 30, -7), 0xFFF9_001E_FFFF, 2, 2078, 2947),
                    ((-32768, 32767, 5), 0x0005_7FFF_8000, 0, 20, 628)]
        for voxel, key, bank, first, second in examples:
            self.assertEqual(tm.voxel_key(*voxel), key)
            got_bank, row0, row1 = tm.hash_place(*voxel)
            self.assertEqual(got_bank, bank)
            self.assertEqual(tm.bucket_number(bank, 0, row0), first)
            self.assertEqual(tm.bucket_number(bank, 1, row1), second)

    def test_rows_are_mask_parities(self):
        # A single key bit sets the row bits whose masks hold it
        for bit in (0, 15, 16, 31, 32, 47):
            key = 1 << bit
            vx, vy, vz = (scenes.signed16(key >> shift) for shift in (0, 16, 32))
            _, row0, row1 = tm.hash_place(vx, vy, vz)
            for table, row in ((0, row0), (1, row1)):
                want = sum(((tm.ROW_MASKS[table][i] >> bit) & 1) << i for i in range(9))
                self.assertEqual(row, want)

    def test_collide_fill_order(self):
        rng = np.random.default_rng(2)
        keys = [tuple(map(int, k)) for k in scenes.collide(rng, 25)]
        table = tm.HashTable()
        bank, row0, row1 = tm.hash_place(*keys[0])
        first = tm.bucket_number(bank, 0, row0)
        second = tm.bucket_number(bank, 1, row1)
        for number, key in enumerate(keys[:24]):
            self.assertEqual(table.insert(key), 0)
            where = table.entries[key]["where"]
            if number < 8:
                # Ties go to table 0, so the buckets fill alternately
                self.assertEqual(where, ("bucket", first if number % 2 == 0 else second,
                                         number // 2))
            else:
                self.assertEqual(where, ("stash", number - 8))
        self.assertIsNone(table.insert(keys[24]))
        self.assertEqual(table.insert(keys[3]), 1)

    def test_table_full_build(self):
        rng = np.random.default_rng(3)
        keys = scenes.collide(rng, 25)
        points = np.concatenate([keys[:24], keys[:24], keys[24:]])
        result = tm.run_build(points, 0, 1000)
        self.assertEqual(result.error, tm.TABLE_FULL)
        self.assertEqual(result.fail_index, 48)
        self.assertEqual(result.voxels, 24)
        self.assertEqual(result.stash_used, 16)


class BuildTests(unittest.TestCase):
    def build(self, kind="sweep", edge=6, points=3000):
        rng = np.random.default_rng(4)
        cloud = scenes.GENERATORS[kind](rng, points=points)
        return cloud, tm.run_build(cloud, edge, 0xFFFF)

    def test_slots_are_a_layout(self):
        cloud, result = self.build()
        self.assertEqual(result.error, tm.OK)
        self.assertEqual(len(set(result.slots.tolist())), len(cloud))
        voxels = tm.quantize(cloud, 6)
        for key, entry in result.table.entries.items():
            members = np.flatnonzero((voxels == key).all(axis=1))
            slots = np.sort(result.slots[members])
            expect = entry["base"] * 8 + np.arange(entry["count"])
            self.assertTrue(np.array_equal(slots, expect))
            # Ranks follow point order inside a voxel
            self.assertTrue(np.array_equal(result.ranks[members], np.arange(len(members))))

    def test_walk_order(self):
        _, result = self.build("cluster", edge=5)
        previous = -1
        last_bucket = -1
        for key in result.table.walk_order():
            entry = result.table.entries[key]
            self.assertGreater(entry["base"], previous)
            previous = entry["base"]
            where = entry["where"]
            if where[0] == "bucket":
                self.assertGreaterEqual(where[1], last_bucket)
                last_bucket = where[1]

    def test_pool_full(self):
        cloud, result = self.build()
        short = tm.run_build(cloud, 6, result.pages - 1)
        self.assertEqual(short.error, tm.POOL_FULL)
        exact = tm.run_build(cloud, 6, result.pages)
        self.assertEqual(exact.error, tm.OK)

    def test_ground_spreads(self):
        rng = np.random.default_rng(5)
        cloud = scenes.ground(rng, points=8000, extent=6000)
        result = tm.run_build(cloud, 4, 0xFFFF)
        self.assertEqual(result.error, tm.OK)
        self.assertEqual(result.stash_used, 0)


class NeighborTests(unittest.TestCase):
    def test_against_brute_force_and_ckdtree(self):
        rng = np.random.default_rng(6)
        cloud = scenes.cluster(rng, points=2500, spread=60)
        edge = 5
        build = tm.run_build(cloud, edge, 0xFFFF)
        queries = cloud[rng.choice(len(cloud), 150, replace=False)] + rng.integers(-3, 4, (150, 3))
        results, _ = tm.select_neighbors(build, queries, 16)
        tree = cKDTree(cloud.astype(float))
        voxels = tm.quantize(cloud, edge)
        for q, result in zip(queries, results):
            qv = np.asarray(q) >> edge
            inside = np.flatnonzero((np.abs(voxels - qv) <= 1).all(axis=1))
            dist = ((cloud[inside].astype(np.int64) - q) ** 2).sum(axis=1)
            order = np.lexsort((inside, dist))
            if len(inside) <= 256:
                self.assertTrue(np.array_equal(result.selected, inside[order][:16]))
            distance, _ = tree.query(q.astype(float), k=16)
            if not result.capped and distance[-1] ** 2 < (1 << edge) ** 2 - 1e-6:
                ball = tree.query_ball_point(q.astype(float), distance[-1] + 1e-6)
                ball = np.array(ball)
                d2 = ((cloud[ball].astype(np.int64) - q) ** 2).sum(axis=1)
                expect = ball[np.lexsort((ball, d2))][:16]
                self.assertTrue(np.array_equal(result.selected, expect))

    def test_grid_edge_never_wraps(self):
        cloud = np.array([[32767, 0, 0], [-32768, 0, 0], [32766, 0, 0]], dtype=np.int32)
        build = tm.run_build(cloud, 0, 100)
        results, _ = tm.select_neighbors(build, [[32767, 0, 0]], 8)
        self.assertEqual(sorted(results[0].selected.tolist()), [0, 2])

    def test_cap(self):
        rng = np.random.default_rng(7)
        cloud = scenes.dense_voxel(rng)
        build = tm.run_build(cloud, 4, 1000)
        results, _ = tm.select_neighbors(build, cloud[:1], 32)
        self.assertTrue(results[0].capped)
        self.assertEqual(results[0].found, 256)
        self.assertTrue(results[0].flags & tm.FLAG_CAP)

    def test_offsets(self):
        self.assertEqual(len(tm.OFFSETS), 27)
        self.assertEqual(tm.OFFSETS[1], (-1, -1, -1))
        self.assertEqual(tm.OFFSETS[2], (0, -1, -1))
        self.assertEqual(tm.OFFSETS[26], (1, 1, 1))


class NumberTests(unittest.TestCase):
    def test_bf16_matches_ml_dtypes(self):
        rng = np.random.default_rng(8)
        x = rng.standard_normal(20000) * np.exp2(rng.integers(-135, 120, 20000))
        x = x.astype(np.float32).astype(np.float64)
        want = x.astype(np.float32).astype(ml_dtypes.bfloat16).view(np.uint16)
        self.assertTrue(np.array_equal(nx.bf16_bits(x), want))

    def test_bf16_single_rounding(self):
        # Halfway in BF16 but not in FP32 after a first rounding
        value = 1.0 + 2.0 ** -8 + 2.0 ** -30
        self.assertEqual(int(nx.bf16_bits([value])[0]), 0x3F81)

    def test_weights_sum(self):
        rng = np.random.default_rng(9)
        for _ in range(200):
            logits = rng.integers(-200000, 200000, size=int(rng.integers(1, 33)))
            w = tm.softmax_weights(logits, 2.0 ** rng.uniform(-20, -10),
                                   rng.uniform(-2, 2, len(logits)).astype(np.float32))
            self.assertLessEqual(abs(int(w.sum()) - 65536), len(logits))

    def test_dominant_saturates(self):
        w = tm.softmax_weights([100000, 0, -5], 1.0, np.zeros(3, np.float32))
        self.assertEqual(w.tolist(), [0xFFFF, 0, 0])


class DescriptorTests(unittest.TestCase):
    def attn(self, **change):
        args = dict(query_addr=0x1000, qrow_addr=0x2000, coord_addr=0x3000, kv_addr=0x4000,
                    out_addr=0x8000, bias_addr=0xC00, count=4, k=16, c=64, h=4,
                    head_scales=[nx.parse_f32(1.0)] * 8, out_scale=nx.parse_f32(-0.5))
        args.update(change)
        return tm.attn_descriptor(**args)

    def test_legal(self):
        self.assertEqual(tm.validate(self.attn()), tm.OK)
        self.assertEqual(tm.validate(self.attn(bias_addr=0x400, bias=1)), tm.OK)
        self.assertEqual(tm.validate(self.attn(c=4, h=1)), tm.OK)

    def test_illegal(self):
        bad = [self.attn(c=2), self.attn(c=16, h=8), self.attn(k=24),
               self.attn(query_addr=0x1008), self.attn(qrow_addr=0x2020),
               self.attn(kv_addr=0x4200), self.attn(out_addr=0x8080),
               self.attn(bias=1, bias_addr=0x200), self.attn(coord_addr=0x3020),
               self.attn(out_scale=nx.parse_f32("2^101")),
               self.attn(out_scale=nx.parse_f32("nan")),
               self.attn(head_scales=[nx.parse_f32(-1.0)] * 8),
               self.attn(head_scales=[nx.parse_f32("2^-101")] * 8)]
        for words in bad:
            self.assertEqual(tm.validate(words), tm.DESC_ERROR)
        self.assertEqual(tm.validate(self.attn(bias=1), bias_en=0), tm.DESC_ERROR)
        self.assertEqual(tm.validate(self.attn(radius=100), radius_en=0), tm.DESC_ERROR)

    def test_scale_bounds(self):
        self.assertTrue(tm.scale_legal(nx.parse_f32("2^-100"), False))
        self.assertTrue(tm.scale_legal(0x7FFFFFFF & nx.parse_f32("2^101") - 1, False))
        self.assertFalse(tm.scale_legal(nx.parse_f32("2^101"), False))


class RingTests(unittest.TestCase):
    def test_signed_release(self):
        self.assertEqual(signed32(0x80000000), -(1 << 31))
        self.assertEqual(signed32(3 - 0xFFFFFFFF), 4)

    def test_checker_passes_ideal_and_catches_faults(self):
        for name in ("build_sweep", "ring_wait"):
            path = os.path.join(CASES, name + ".json")
            if not os.path.exists(path):
                continue
            with tempfile.TemporaryDirectory() as directory:
                with redirect_stdout(io.StringIO()):
                    gen_case.main([path, "--seed", "3", "--out", directory])
                    with open(os.path.join(directory, "gen.json")) as source:
                        seed = json.load(source)["seed"]
                    from .case import load_case
                    emulate.run(Plan(load_case(path), seed), directory)
                    self.assertEqual(check_case.main([path, "--dir", directory]), 0, name)

                    # Flip one byte of every dump in turn
                    dumps = [f for f in os.listdir(directory) if f.startswith("final_")]
                    for dump in dumps:
                        memory = Memory.load(os.path.join(directory, dump))
                        if not memory.beats:
                            continue
                        beat = sorted(memory.beats)[len(memory.beats) // 2]
                        if dump == "final_ring.hex":
                            beat = min(memory.beats) + 96
                        original = memory.beats[beat]
                        memory.beats[beat] = bytes([original[0] ^ 0x40]) + original[1:]
                        memory.save(os.path.join(directory, dump))
                        self.assertEqual(check_case.main([path, "--dir", directory]), 1, dump)
                        memory.beats[beat] = original
                        memory.save(os.path.join(directory, dump))

                    os.remove(os.path.join(directory, "sim.log"))
                    self.assertEqual(check_case.main([path, "--dir", directory]), 1)

    def test_bias_error_words(self):
        path = os.path.join(CASES, "ring_invalid.json")
        from .case import load_case
        with tempfile.TemporaryDirectory() as directory:
            with redirect_stdout(io.StringIO()):
                gen_case.main([path, "--seed", "3", "--out", directory])
                with open(os.path.join(directory, "gen.json")) as source:
                    seed = json.load(source)["seed"]
                plan = Plan(load_case(path), seed)
                emulate.run(plan, directory)
                self.assertEqual(check_case.main([path, "--dir", directory]), 0)
            causes = {e.job: e.cause for e in plan.engine.history}
            self.assertEqual(causes["bias_nan"], "bias")
            self.assertEqual(causes["k3"], "validation")
            self.assertIsNone(causes["ok_limits"])

            # Set status words and the page fetch counter of one job
            ring = os.path.join(directory, "final_ring.hex")
            log = os.path.join(directory, "sim.log")
            original = (Memory.load(ring), open(log).read())
            slots = {e.job: e.index for e in plan.engine.history}

            def run(job, word, value, fetches=None):
                memory = Memory.load(ring)
                address = plan.ring_base + 128 * slots[job] + 4 * word
                memory.write(address, value.to_bytes(4, "little"))
                memory.save(ring)
                if fetches is not None:
                    with open(log, "w") as text:
                        text.write(original[1].replace(f"STAT {job}_PERF_PAGE_FETCH 0\n",
                                                       f"STAT {job}_PERF_PAGE_FETCH {fetches}\n"))
                with redirect_stdout(io.StringIO()):
                    status = check_case.main([path, "--dir", directory])
                original[0].save(ring)
                with open(log, "w") as text:
                    text.write(original[1])
                return status

            self.assertEqual(run("bias_nan", 27, 2, fetches=2), 0)
            self.assertEqual(run("bias_nan", 27, 2), 1)
            self.assertEqual(run("bias_nan", 27, 1000, fetches=1000), 1)
            self.assertEqual(run("bias_nan", 26, 1), 1)
            self.assertEqual(run("bias_nan", 25, 1), 1)
            self.assertEqual(run("k3", 27, 1), 1)


class CaseFileTests(unittest.TestCase):
    def test_every_case_generates(self):
        for file in sorted(os.listdir(CASES)):
            if not file.endswith(".json"):
                continue
            with self.subTest(case=file), tempfile.TemporaryDirectory() as directory:
                with redirect_stdout(io.StringIO()):
                    status = gen_case.main([os.path.join(CASES, file), "--seed", "1",
                                            "--out", directory])
                self.assertEqual(status, 0)
                self.assertTrue(os.path.exists(os.path.join(directory, "host.txt")))


if __name__ == "__main__":
    unittest.main()
