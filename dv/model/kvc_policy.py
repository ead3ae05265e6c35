#!/usr/bin/env python3
"""Page fetches of the KV cache under several replacement policies"""

import argparse
import json
import os
import sys
import bisect
from collections import OrderedDict

import numpy as np

if __package__ in (None, ""):
    sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
    from dv.model import ty_model as tm
    from dv.model.case import Plan, load_case
else:
    from . import ty_model as tm
    from .case import Plan, load_case

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
SLOTS = 128
GRID_TOP = 65535
CLASS_CAP = 14
FRONT = 2
SWEEP_STAGES = 6
HINT_STAGES = 2


def offset_binary(voxel):
    return tuple((c + 32768) & 0xFFFF for c in voxel)


def interleave(unsigned):
    code = 0
    for bit in range(16):
        for axis in range(3):
            code |= ((unsigned[axis] >> bit) & 1) << (3 * bit + axis)
    return code


def groups_of(plan, job_name):
    """Voxel groups of a job in query order: voxel, Morton code and page list."""
    job = plan.jobs[job_name]
    build = job.build.model
    voxels = tm.quantize(job.queries, build.edge)
    groups = []
    previous = None
    for row in map(tuple, voxels):
        voxel = tuple(int(c) for c in row)
        if voxel == previous:
            groups[-1]["queries"] += 1
            continue
        previous = voxel
        _, offsets, pages, _ = tm.gather_candidates(build, voxel)
        listed = []
        seen = set()
        for offset, page in zip(offsets.tolist(), pages.tolist()):
            if page in seen:
                continue
            seen.add(page)
            delta = tm.OFFSETS[offset]
            listed.append((page, tuple(v + d for v, d in zip(voxel, delta))))
        groups.append({"voxel": voxel, "code": tm.morton_key(voxel), "pages": listed,
                       "queries": 1})
    return job, groups


class Cache:
    """Slots, pins and the release list; the policy picks among unpinned slots."""

    def __init__(self, policy, future=None, lag=1):
        self.policy = policy
        self.slot_page = {}
        self.page_slot = {}
        self.pins = {}
        self.free = OrderedDict((slot, None) for slot in range(SLOTS))
        self.codes = {}
        self.rank = {}
        self.fetches = 0
        self.future = future
        self.lag = lag
        self.now = 0
        self.reference = 0
        self.history = []

    def next_code(self, slot, reference):
        """Smallest Morton code at or after the reference among the slot's 27 neighbors."""
        codes = self.codes[slot]
        index = bisect.bisect_left(codes, reference)
        return codes[index] if index < len(codes) else None

    def lagged_reference(self):
        """Reference of the group `lag` groups back, as a sweep that revisits each slot once a
        group would see it."""
        return self.history[max(0, len(self.history) - 1 - self.lag)]

    def distance_class(self, slot, reference=None):
        """Bit length of next use XOR reference, capped, and the top class for no further use."""
        if reference is None:
            reference = self.lagged_reference()
        use = self.next_code(slot, reference)
        if use is None:
            return CLASS_CAP + 1
        return min(CLASS_CAP, (use ^ reference).bit_length())

    def next_key(self, slot, mantissa, cap, reference=None):
        """Leading bits of the Morton distance to the next use: the bit length, capped, and
        `mantissa` bits below the leading one, with the top key for no further use."""
        if reference is None:
            reference = self.lagged_reference()
        use = self.next_code(slot, reference)
        if use is None:
            return (cap + 1) << mantissa
        distance = use - reference
        length = distance.bit_length()
        if length >= cap:
            return cap << mantissa
        below = max(length - 1, 0)
        fraction = distance & ((1 << below) - 1)
        if below >= mantissa:
            fraction >>= below - mantissa
        else:
            fraction <<= mantissa - below
        return (length << mantissa) | fraction

    def rank_of(self, slot, reference=None):
        """Victim rank of a keyed policy; the largest goes first."""
        if self.policy == "distance_class":
            return self.distance_class(slot, reference)
        if self.policy.startswith("key"):
            fields = self.policy.split(":")
            mantissa = int(fields[1])
            cap = int(fields[2]) if len(fields) > 2 else CLASS_CAP
            return self.next_key(slot, mantissa, cap, reference)
        raise ValueError(self.policy)

    def top_rank(self):
        """Rank of a slot without a valid tag or without a further use."""
        if self.policy.startswith("key"):
            fields = self.policy.split(":")
            mantissa = int(fields[1])
            cap = int(fields[2]) if len(fields) > 2 else CLASS_CAP
            return (cap + 1) << mantissa
        return CLASS_CAP + 1

    def best(self, slots):
        """Largest rank among the slots, the lowest slot number on a tie."""
        return max(slots, key=lambda slot: (self.rank_of(slot), -slot), default=None)

    def pick(self):
        for slot in self.free:
            if slot not in self.codes:
                return slot
        if self.policy == "lru":
            return next(iter(self.free))
        if self.policy == "dead_first":
            for slot in self.free:
                if self.codes[slot][-1] < self.reference:
                    return slot
            return next(iter(self.free))
        if self.policy == "morton_next":
            return max(self.free, key=lambda s: (self.next_code(s, self.reference) or 1 << 60,
                                                 -self.rank[s]))
        if self.policy == "distance_class" or self.policy.startswith("key"):
            return self.best(self.free)
        if self.policy == "opt":
            best = None
            best_use = -1
            for slot in self.free:
                use = self.future.next_use(self.slot_page[slot], self.now)
                if use > best_use:
                    best, best_use = slot, use
            return best
        raise ValueError(self.policy)

    def lookup(self, page, voxel, victim=None):
        slot = self.page_slot.get(page)
        if slot is None:
            slot = self.pick() if victim is None else victim
            old = self.slot_page.pop(slot, None)
            if old is not None:
                del self.page_slot[old]
            self.slot_page[slot] = page
            self.page_slot[page] = slot
            self.codes[slot] = neighbor_codes(voxel)
            self.fetches += 1
        self.free.pop(slot, None)
        self.pins[slot] = self.pins.get(slot, 0) + 1
        return slot

    def release(self, slot):
        self.pins[slot] -= 1
        if self.pins[slot] == 0:
            self.free[slot] = None
            self.rank[slot] = self.now


def neighbor_codes(voxel):
    """Sorted Morton codes of the voxel's neighbors inside the grid, itself included."""
    codes = []
    for dx, dy, dz in tm.OFFSETS:
        key = (voxel[0] + dx, voxel[1] + dy, voxel[2] + dz)
        if all(-32768 <= c <= 32767 for c in key):
            codes.append(tm.morton_key(key))
    return sorted(codes)


class Future:
    """Group index of every page's next use, for the best possible order."""

    def __init__(self, groups):
        self.uses = {}
        for number, group in enumerate(groups):
            for page, _ in group["pages"]:
                self.uses.setdefault(page, []).append(number)

    def next_use(self, page, now):
        uses = self.uses.get(page, [])
        index = np.searchsorted(uses, now, side="right")
        return uses[index] if index < len(uses) else 1 << 40


class Sweep:
    """Keys held per slot and rewritten one slot a cycle, as the cache's sweep does.

    A slot read in cycle t is keyed against the reference of that cycle and written at the end
    of cycle t + SWEEP_STAGES - 1. A take of the slot in any cycle from the read to the write
    drops the result, and so does an allocation in the cycle before the read, whose voxel is
    written a cycle late. A take sets the key to 0 and wins over a write in its cycle. The
    victim hint sees the keys of HINT_STAGES cycles before."""

    def __init__(self, cache):
        self.cache = cache
        self.keys = [cache.top_rank()] * SLOTS
        self.slot = 0
        self.stages = []
        self.taken = set()
        self.allocated = set()
        self.allocated_before = set()
        self.seen = [list(self.keys) for _ in range(HINT_STAGES + 1)]
        self.cycles = 0

    def take(self, slot, allocated):
        self.taken.add(slot)
        if allocated:
            self.allocated.add(slot)

    def hint_key(self, slot):
        return self.seen[0][slot]

    def step(self, reference):
        """End a cycle: read one slot, drop killed results, write the oldest, apply the takes."""
        self.stages.append((self.slot, reference))
        self.slot = (self.slot + 1) % SLOTS
        kill = self.taken | self.allocated_before
        self.stages = [(slot, ref) if slot not in kill else (None, ref)
                       for slot, ref in self.stages]
        if len(self.stages) == SWEEP_STAGES:
            slot, ref = self.stages.pop(0)
            if slot is not None:
                if slot in self.cache.codes:
                    self.keys[slot] = self.cache.rank_of(slot, ref)
                else:
                    self.keys[slot] = self.cache.top_rank()
        for slot in self.taken:
            self.keys[slot] = 0
        self.allocated_before = self.allocated
        self.allocated = set()
        self.taken = set()
        self.seen.append(list(self.keys))
        self.seen.pop(0)
        self.cycles += 1


def replay(groups, policy, window, lag=1):
    """Look up each group with `window` - 1 older groups still pinned."""
    cache = Cache(policy, Future(groups) if policy == "opt" else None, lag)
    held = []
    for number, group in enumerate(groups):
        cache.now = number
        cache.reference = group["code"]
        cache.history.append(group["code"])
        slots = [cache.lookup(page, voxel) for page, voxel in group["pages"]]
        held.append(slots)
        if len(held) >= window:
            for slot in held.pop(0):
                cache.release(slot)
    return cache.fetches


def replay_front(groups, policy, window, lag=1, gap=16, sweep=False, pace=0.0):
    """Look up pairs of pages a cycle with victims only from two front entries.

    One listed slot a cycle moves into a free front entry, never while an unlink waits. It is
    the slot of the best rank (the hint), which is usable only every other cycle in a run of
    moves, or the oldest released slot when both entries were empty at the start of the
    cycle. A pair with a miss that finds no entry stalls. `gap` idle cycles follow each
    group's lookups. With `pace`, a group is not looked up before its first query's turn at
    `pace` cycles a query. With `sweep`, ranks come from a Sweep against the reference the
    tags load with every pair that fires, in place of every rank recomputed at each move."""
    cache = Cache(policy, None, lag)
    keys = Sweep(cache) if sweep else None
    front = []
    state = {"unlinks": 0, "staged": False, "hinted": False, "entries": 0, "cycle": 0,
             "ref": 0, "ref_next": 0}

    def rank(slot):
        if keys is not None:
            return keys.hint_key(slot)
        if slot not in cache.codes:
            return 1 << 20
        return cache.rank_of(slot)

    def move(pushed=0):
        """End a cycle: decide the move on the registered state, then advance the unlinks."""
        blocked = state["unlinks"] > 0 or state["staged"]
        state["staged"] = state["unlinks"] > 0
        state["unlinks"] = max(0, state["unlinks"] - 1) + pushed
        hinted = False
        if not blocked and state["entries"] < FRONT and cache.free:
            slot = None
            if not state["hinted"]:
                slot = max(cache.free, key=lambda s: (rank(s), -s))
                hinted = True
            elif state["entries"] == 0:
                slot = next(iter(cache.free))
            if slot is not None:
                del cache.free[slot]
                front.append(slot)
        state["hinted"] = hinted
        state["entries"] = len(front)
        if keys is not None:
            keys.step(state["ref"])
        state["ref"] = state["ref_next"]
        state["cycle"] += 1

    held = []
    queries = 0
    for number, group in enumerate(groups):
        while pace and state["cycle"] < int(queries * pace):
            move()
        queries += group["queries"]
        cache.now = number
        cache.reference = group["code"]
        cache.history.append(group["code"])
        slots = []
        pages = group["pages"]
        for first in range(0, len(pages), 2):
            pair = pages[first:first + 2]
            while True:
                hit_slots = [cache.page_slot.get(page) for page, _ in pair]
                misses = sum(slot is None for slot in hit_slots)
                spare = [slot for slot in front if slot not in hit_slots]
                if misses <= len(spare):
                    break
                move()
            victims = iter(spare)
            pushed = 0
            for (page, voxel), slot in zip(pair, hit_slots):
                if slot is None:
                    victim = next(victims)
                    front.remove(victim)
                    slots.append(cache.lookup(page, voxel, victim))
                    if keys is not None:
                        keys.take(victim, True)
                    continue
                if slot in front:
                    front.remove(slot)
                elif slot in cache.free:
                    pushed += 1
                slots.append(cache.lookup(page, voxel))
                if keys is not None:
                    keys.take(slot, False)
            state["ref_next"] = group["code"]
            move(pushed)
        held.append(slots)
        if len(held) >= window:
            for slot in held.pop(0):
                cache.release(slot)
        for _ in range(gap):
            move()
    return cache.fetches


def read_beats(plan, job, groups, ratio):
    """Read beats a query at a fetch ratio: page fills, then query records and Q rows."""
    build = job.build.model
    points = (build.slot_point.reshape(-1, tm.PAGE_POINTS) >= 0).sum(axis=1)
    touched = sorted({page for group in groups for page, _ in group["pages"]})
    fill = points[touched]
    page_beats = float(np.sum(4 * fill + np.where(fill > 4, 2, 1)))
    query_beats = -(-8 * job.count // 32) + 2 * job.count
    return (ratio * page_beats + query_beats) / max(job.count, 1)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Replay a case's page requests under "
                                     "several replacement policies")
    parser.add_argument("cases", nargs="+", help="case files, each CASE:SEED")
    parser.add_argument("--job", default="a")
    parser.add_argument("--windows", default="3,4,5",
                        help="groups pinned at a lookup, the current one included")
    parser.add_argument("--policies", default="lru,dead_first,distance_class,morton_next,opt",
                        help="also key:M or key:M:CAP, M bits below the leading one of the "
                        "next use distance with its bit length capped at CAP")
    parser.add_argument("--lag", type=int, default=1,
                        help="groups by which the distance classes' reference trails")
    parser.add_argument("--front", action="store_true",
                        help="take victims only from the release list's two front entries")
    parser.add_argument("--gap", type=int, default=16,
                        help="idle cycles after each group's lookups, with --front")
    parser.add_argument("--sweep", action="store_true",
                        help="with --front, keep the ranks in a one-slot-a-cycle sweep against "
                        "the reference of each fired pair")
    parser.add_argument("--pace", type=float, default=0.0,
                        help="with --front, cycles a query before which a group is not looked "
                        "up (0 for no pacing)")
    args = parser.parse_args(argv)
    windows = [int(w) for w in args.windows.split(",")]
    policies = args.policies.split(",")
    for item in args.cases:
        path, seed = item.rsplit(":", 1)
        if not os.path.isabs(path) and not os.path.exists(path):
            path = os.path.join(ROOT, "dv", "tests", "cases", path)
        print(f"case {os.path.basename(path)} seed {seed}", flush=True)
        plan = Plan(load_case(path), int(seed))
        job, groups = groups_of(plan, args.job)
        distinct = len({page for group in groups for page, _ in group["pages"]})
        print(f"  {job.count} queries, {len(groups)} groups, {distinct} distinct pages",
              flush=True)
        results = {}
        for policy in policies:
            for window in windows:
                if args.front or args.sweep:
                    fetches = replay_front(groups, policy, window, args.lag, args.gap,
                                           args.sweep, args.pace)
                else:
                    fetches = replay(groups, policy, window, args.lag)
                ratio = fetches / max(distinct, 1)
                results[f"{policy}/{window}"] = ratio
                print(f"  {policy:12s} window {window}: {fetches} fetches, ratio {ratio:.3f}, "
                      f"{read_beats(plan, job, groups, ratio):.2f} read beats a query",
                      flush=True)
        print(f"  read beats a query at ratio 1.0: {read_beats(plan, job, groups, 1.0):.2f}",
              flush=True)
        print("RESULT " + json.dumps({"case": os.path.basename(path), "ratios": results}),
              flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
