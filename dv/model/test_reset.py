# Self-tests of the reset memory check

import io
import os
import tempfile
import unittest
from contextlib import redirect_stdout

from . import check_case, emulate, gen_case
from . import ty_model as tm
from .case import STATUS_OFFSET, Plan, load_case
from .memimage import Memory

HERE = os.path.dirname(os.path.abspath(__file__))
CASE = os.path.join(HERE, "..", "tests", "cases", "reset_fills.json")
SEED = 5


class ResetRuleTests(unittest.TestCase):
    """An emulated run with a reset image made by hand, then one fault at a time."""

    def setUp(self):
        self.temp = tempfile.TemporaryDirectory()
        self.dir = self.temp.name
        with redirect_stdout(io.StringIO()):
            gen_case.main([CASE, "--seed", str(SEED), "--out", self.dir])
            self.plan = Plan(load_case(CASE), SEED)
            emulate.run(self.plan, self.dir)
        point = self.plan.resets[0]
        self.file = os.path.join(self.dir, point["file"])
        self.job = self.plan.jobs[point["job"]]
        self.status = self.plan.ring_base + 128 * point["index"] + STATUS_OFFSET

        # Memory at the reset: the build done, four records written, the fifth in part
        image = self.plan.memory()
        for execution in point["completed"]:
            emulate.apply(self.plan, image, execution)
        final = Memory.load(os.path.join(self.dir, f"final_{self.job.out_region.name}.hex"))
        low = self.job.out_region.address
        for address in range(low, low + 256 * 4 + 64, 32):
            if address - low < 256 * 4 and (address - low) % 256 >= 32 * self.burst():
                continue
            image.beats[address] = final.beats[address]
        self.image = image
        self.final = final

    def tearDown(self):
        self.temp.cleanup()

    def burst(self):
        return 1 + -(-self.job.k // 16) + -(-self.job.c // 16)

    def check(self, image):
        image.save(self.file)
        with redirect_stdout(io.StringIO()) as out:
            status = check_case.main([CASE, "--dir", self.dir])
        return status, out.getvalue()

    def test_ideal_passes(self):
        status, out = self.check(self.image)
        self.assertEqual(status, 0, out)
        self.assertIn("4 complete, 1 partly written", out)

    def test_status_written(self):
        self.image.beats[self.status] = bytes([tm.OK]) + bytes(2) + b"\x80" + bytes(28)
        self.assertEqual(self.check(self.image)[0], 1)

    def test_write_outside(self):
        kv = self.job.kv_region.address + 1024
        self.image.beats[kv] = bytes(b ^ 1 for b in self.image.beats.get(kv, bytes(32)))
        self.assertEqual(self.check(self.image)[0], 1)

    def test_record_beat_neither(self):
        address = self.job.out_region.address + 256 * 2 + 32 * (self.burst() - 1)
        self.image.beats[address] = bytes(31) + b"\x01"
        self.assertEqual(self.check(self.image)[0], 1)

    def test_write_past_burst(self):
        address = self.job.out_region.address + 256 * 9 + 32 * self.burst()
        self.image.beats[address] = bytes(32)
        self.assertEqual(self.check(self.image)[0], 1)


if __name__ == "__main__":
    unittest.main()


class BuildResetTests(unittest.TestCase):
    """The build rule: slot words old, rank or slot, coordinate records old or final."""

    def test_build_rule(self):
        case = os.path.join(HERE, "..", "tests", "cases", "reset_build.json")
        with tempfile.TemporaryDirectory() as directory:
            with redirect_stdout(io.StringIO()):
                gen_case.main([case, "--seed", str(SEED), "--out", directory])
                plan = Plan(load_case(case), SEED)
                emulate.run(plan, directory)
            point = plan.resets[0]
            job = plan.jobs[point["job"]]
            model = job.model
            image = plan.memory()
            slots = model.ranks.copy()
            slots[:100] = model.slots[:100]
            image.write(job.slots_region.address, slots.astype("<u4").tobytes())
            done = Memory()
            emulate.apply(plan, done, point_execution(plan, job))
            for slot in range(40):
                if model.slot_point[slot] < 0:
                    continue
                address = job.coords_region.address + 8 * slot
                image.write(address, done.read(address, 8))

            def check(memory):
                memory.save(os.path.join(directory, point["file"]))
                with redirect_stdout(io.StringIO()) as out:
                    status = check_case.main([case, "--dir", directory])
                return status, out.getvalue()

            status, out = check(image)
            self.assertEqual(status, 0, out)
            self.assertIn("0 old of 6000", out)
            image.write(job.slots_region.address + 4 * 200, (12345678).to_bytes(4, "little"))
            self.assertEqual(check(image)[0], 1)


def point_execution(plan, job):
    for execution in plan.engine.history:
        if execution.job == job.name and execution.code == tm.OK:
            return execution
    raise AssertionError(f"{job.name} never completes in the model")
