#!/usr/bin/env python3
"""Tychy-LHR results against the reference model"""

import argparse
import json
import sys
from collections import defaultdict
from pathlib import Path

# Keep an import failure for main, which reports it as a failed check
try:
    from dv.lhr.gen_case import config_from_json
    from dv.lhr.model import detect
    from dv.lhr.model import lhr_model as lm
    IMPORT_ERROR = None
except ImportError as error:
    IMPORT_ERROR = error

PROCESS_CYCLES = 4160
PUBLISH_CYCLES = 256
CLEAR_CYCLES = 1100
COUNTERS = ["EVT_TAKEN", "EVT_GATED", "EVT_LOST", "SHOTS", "COLUMNS", "DROPPED", "POINTS",
            "SAT_CHANNELS", "RING_WAIT"]
REG_CTRL = 0x004
MASK32 = 0xFFFF_FFFF


class Checker:
    def __init__(self, case, out_dir):
        self.case = case
        self.dir = out_dir
        self.errors = []
        self.targets = []

    def error(self, text):
        if len(self.errors) < 40:
            print(f"ERROR {text}", flush=True)
        self.errors.append(text)

    def target(self, name, measured, figure, met):
        line = f"TARGET {name}: measured {measured}, target {figure}: {'MET' if met else 'MISSED'}"
        print(line, flush=True)
        self.targets.append(line)
        if not met:
            self.errors.append(f"target {name} missed")

    # Files the simulation wrote

    def load(self):
        self.expected = json.loads((self.dir / "expected.json").read_text())
        self.records = defaultdict(list)
        self.response = {}
        for line in self.lines("records.txt"):
            _, run, index, cycle, response, low, high = line
            self.records[int(run)].append((int(index), int(cycle),
                                           int(low, 16) | (int(high, 16) << 64)))
            self.response[(int(run), int(index))] = int(response)
        self.writes = defaultdict(list)
        self.reads = defaultdict(list)
        self.logged = defaultdict(dict)
        self.counters = defaultdict(dict)
        self.races = defaultdict(list)
        self.probes = defaultdict(lambda: defaultdict(list))
        self.meets = defaultdict(list)
        for words in self.lines("regs.txt"):
            run = int(words[1])
            if words[0] == "W":
                self.writes[run].append({"addr": int(words[2], 16), "data": int(words[3], 16),
                                         "resp": int(words[5]), "hs": int(words[6]),
                                         "b": int(words[7])})
            elif words[0] == "R":
                self.reads[run].append((int(words[2], 16), int(words[3], 16)))
            elif words[0] == "L":
                self.logged[run][words[2]] = int(words[4], 16)
            elif words[0] == "C":
                self.counters[run][words[3]] = int(words[4])
            elif words[0] == "Q":
                self.probes[run][words[2]].append((int(words[3]), int(words[4], 16)))
            elif words[0] == "M":
                self.meets[run].append(dict(zip(
                    ("delay", "target", "hs", "release", "written", "rd_after", "wr_before",
                     "wr_after"), (int(w) for w in words[2:10]))))
            elif words[0] == "X":
                self.races[run].append({"tag": words[2], "addr": int(words[3], 16),
                                        "data": int(words[4], 16), "beat": int(words[6]),
                                        "access": int(words[7])})
        self.events = [line for line in self.lines("events.txt")]
        self.bursts = [line for line in self.lines("bursts.txt")]

    def lines(self, name):
        path = self.dir / name
        if not path.is_file():
            self.error(f"{name} was not written")
            return []
        return [line.split() for line in path.read_text().splitlines() if line.strip()]

    def beats(self, run):
        beats = []
        for line in (self.dir / f"beats_{run}.txt").read_text().splitlines():
            gap, kind, data = line.split()
            beats.append((int(gap), int(kind), int(data, 16)))
        return beats

    def event_cycle(self, name, run):
        for words in self.events:
            if words[0] == name and int(words[1]) == run:
                return int(words[-1]) if name != "reset" else int(words[2])
        return None

    # One run

    def check_run(self, run, entry):
        cfg = config_from_json(entry["config"])
        mode = entry["mode"]
        checks = entry["checks"]
        columns = entry["columns"]
        beats = self.beats(run)
        start = None
        for words in self.events:
            if words[0] == "sensor_start" and int(words[1]) == run:
                start = int(words[2])
        if start is None:
            self.error(f"run {run}: the sensor never started")
            return

        # Cycle of every beat, and what each column holds
        cycle = start - 1
        column_cycles = []
        pre_slots = 0
        slots = []
        shots = []
        current = None
        beat_cycles = []
        for gap, kind, data in beats:
            cycle += gap + 1
            beat_cycles.append(cycle)
            if kind == lm.COLUMN:
                column_cycles.append(cycle)
                if current is not None:
                    slots.append(current[0])
                    shots.append(current[1])
                current = [0, 0]
            elif kind == lm.EVENTS:
                count = len(lm.unpack_events(data))
                if current is None:
                    pre_slots += count
                else:
                    current[0] += count
            elif kind == lm.SHOT and current is not None:
                current[1] += 1
        total_slots = pre_slots + sum(slots) + (current[0] if current else 0)
        if len(slots) != len(columns):
            self.error(f"run {run}: {len(columns)} columns expected but {len(slots)} in the beats")
            return

        # Cycle from which the engine no longer sees the beats
        cut = None
        if mode == "stop":
            enable_seen = False
            for write in self.writes[run]:
                if write["addr"] == REG_CTRL and write["data"] & 1:
                    enable_seen = True
                elif write["addr"] == REG_CTRL and enable_seen and not write["data"] & 1:
                    cut = write["b"]
                    break
            if cut is None:
                self.error(f"run {run}: no write clearing ENABLE")
                return
        elif mode == "reset":
            cut = self.event_cycle("reset", run)
            for words in self.events:
                if words[0] == "reset" and int(words[1]) == run and int(words[2]) > start:
                    cut = int(words[2])
                    break
            if cut is None:
                self.error(f"run {run}: no reset")
                return
        elif mode == "error":
            for words in self.events:
                if words[0] == "bus_error" and int(words[1]) == run:
                    cut = int(words[3])
            if cut is None:
                self.error(f"run {run}: no bus error")
                return
        truncated = cut is not None

        # No burst is issued once ENABLE is cleared or the block halts
        if mode in ("stop", "error"):
            for words in self.bursts:
                if int(words[1]) == run and int(words[6]) > cut + (1 if mode == "error" else 0):
                    self.error(f"run {run}: burst {words[2]} first presented in cycle {words[6]}, "
                               f"after the engine stopped in cycle {cut}")
                    break

        # Records in ring order, split at column records
        records = sorted(self.records.get(run, []))
        for position, (index, _, _) in enumerate(records):
            if index != position:
                self.error(f"run {run}: record index {index} where {position} was due")
                return
        groups = []
        points = []
        for index, seen, rec in records:
            kind = lm.record_type(rec)
            if kind == lm.REC_POINT:
                points.append((index, rec))
            elif kind == lm.REC_COLUMN:
                groups.append((points, index, seen, rec))
                points = []
            else:
                self.error(f"run {run}: record {index} has type {kind}: {rec:032x}")
                return
        tail = points

        # Every delivered column bit for bit, and every column number accounted for
        next_number = 0
        dropped = set()
        reported = []
        delivered = {}
        publish_worst = None
        for points, index, seen, rec in groups:
            fields = lm.decode_column(rec)
            gap = fields["dropped"]
            reported.append(gap)

            # Numbers wrap at 2^16 and drop counts saturate, so find the column that fits both
            number = next((n for n in range(next_number, len(columns))
                           if n & 0xFFFF == fields["number"]
                           and min(n - next_number, 0xFFFF) == gap), None)
            if number is None:
                self.error(f"run {run}: record {index}: column {fields['number']} reports {gap} "
                           f"dropped before it, which fits no column closed from column "
                           f"{next_number} on ({len(columns)} closed)")
                return
            dropped.update(range(next_number, number))
            close_cycle = column_cycles[number + 1]
            if truncated and close_cycle >= cut:
                self.error(f"run {run}: column {number} closed in cycle {close_cycle}, after the "
                           f"engine stopped in cycle {cut}")
            want = columns[number]
            want_column = int(want["column"], 16) | (gap << 80)
            if rec != want_column:
                self.error(f"run {run}: record {index}: column record {rec:032x}, expected "
                           f"{want_column:032x} ({diff_fields(rec, want_column, True)})")
            self.compare_points(run, number, [p for _, p in points],
                                [int(p, 16) for p in want["points"]], [i for i, _ in points],
                                complete=True)
            delivered[number] = [p for _, p in points]
            latency = seen - close_cycle
            if publish_worst is None or latency > publish_worst[0]:
                publish_worst = (latency, number, self.response[(run, index)] - close_cycle)
            next_number = number + 1

        if tail:
            if not truncated:
                self.error(f"run {run}: {len(tail)} point records after the last column record")
            else:
                matched = any(
                    self.prefix_match([p for _, p in tail],
                                      [int(p, 16) for p in columns[n]["points"]])
                    for n in range(next_number, len(columns)))
                if not matched:
                    self.error(f"run {run}: the {len(tail)} records after the last column record "
                               f"match no part of a later column; first {tail[0][1]:032x}")

        # Drops and counters
        counters = self.counters.get(run)
        print(f"check: run {run} ({mode}): {len(groups)} columns delivered of {len(columns)}, "
              f"{len(records)} records, dropped reported {sum(reported)}", flush=True)
        if mode == "full":
            trailing = set(range(next_number, len(columns)))
            dropped |= trailing
            self.check_full_counters(run, entry, cfg, counters, dropped, slots, shots, pre_slots,
                                     column_cycles, delivered)
        elif mode == "stop" or mode == "error":
            self.check_cut_counters(run, entry, counters, total_slots, column_cycles, cut,
                                    delivered, tail)
        if checks.get("drop_reports") is not None:
            runs = sum(1 for g in reported if g)
            if runs < checks["drop_reports"]:
                self.error(f"run {run}: {runs} column records report drops, "
                           f"{checks['drop_reports']} wanted by the case")
        if checks.get("reach_outstanding"):
            events = []
            for words in self.bursts:
                if words[0] == "B" and int(words[1]) == run:
                    events += [(int(words[7]), 1), (int(words[8]) + 1, -1)]
            level = most = 0
            for _, step in sorted(events):
                level += step
                most = max(most, level)
            print(f"check: run {run}: at most {most} bursts waited for a response", flush=True)
            if most < checks["reach_outstanding"]:
                self.error(f"run {run}: at most {most} bursts waited for a response, the case "
                           f"needs {checks['reach_outstanding']}")
        if checks.get("drop_before_report"):
            self.check_drop_order(run, groups, column_cycles)
        if checks.get("publish") and publish_worst is not None:
            limit = PROCESS_CYCLES + PUBLISH_CYCLES
            self.target("publication", f"{publish_worst[0]} cycles from COLUMN beat to the column "
                        f"record seen published (column {publish_worst[1]}, its write response "
                        f"after {publish_worst[2]})",
                        f"at most {limit}", publish_worst[0] <= limit)
        if checks.get("rate"):
            event_beats = sum(1 for _, kind, _ in beats if kind == lm.EVENTS)
            taken = counters.get("EVT_TAKEN", 0) if counters else 0
            full = all(len(lm.unpack_events(d)) == 4 for _, k, d in beats if k == lm.EVENTS)
            expected_taken = sum(c["taken"] for c in columns)
            self.target("event intake", f"{total_slots / max(1, event_beats):.2f} events a cycle "
                        f"over {event_beats} back-to-back beats, ready high in every cycle, "
                        f"EVT_TAKEN {taken} of {expected_taken}",
                        "4 events a cycle, none lost",
                        full and taken == expected_taken and not self.errors)
        if checks.get("process"):
            periods = [b - a for a, b in zip(column_cycles, column_cycles[1:])]
            drops = counters.get("DROPPED") if counters else None
            self.target("process pass", f"{drops} dropped of {len(columns)} columns "
                        f"{min(periods)} to {max(periods)} cycles apart",
                        f"no drop at {PROCESS_CYCLES} cycles a column", drops == 0)
        if checks.get("detection"):
            self.check_detection(run, entry, cfg, delivered, columns)
        if checks.get("find_peaks"):
            self.check_find_peaks(run, cfg, beats)
        if checks.get("race"):
            self.check_races(run)
        if checks.get("meet"):
            self.check_meet(run)
        if checks.get("clear_time"):
            self.check_clear_time(run)

    def response_cycles(self, run):
        """Cycle of the OKAY response that covered each record, in ring order."""
        cycles = []
        for words in self.bursts:
            if words[0] == "B" and int(words[1]) == run and int(words[5]) == 0:
                cycles += [int(words[8])] * (int(words[4]) // 2)
        return cycles

    def check_drop_order(self, run, groups, column_cycles):
        # A later run of drops starts before the response of the burst that holds the record
        # reporting the first run, so that record cannot have been published yet
        responses = self.response_cycles(run)
        reports = [(lm.decode_column(rec), index) for _, index, _, rec in groups
                   if lm.decode_column(rec)["dropped"]]
        for (first, index), (second, _) in zip(reports, reports[1:]):
            start = second["number"] - second["dropped"]
            if index < len(responses) and column_cycles[start] < responses[index]:
                print(f"check: run {run}: drops from column {start} began in cycle "
                      f"{column_cycles[start]}, before the response in cycle {responses[index]} "
                      f"that published column {first['number']} reporting {first['dropped']} "
                      f"drops", flush=True)
                return
        self.error(f"run {run}: no run of drops began before the previous run was reported")

    def compare_points(self, run, number, got, want, indices, complete):
        got_by = group_by_channel(got)
        want_by = group_by_channel(want)
        for channel in range(lm.CHANNELS):
            g = got_by.get(channel, [])
            w = want_by.get(channel, [])
            if g == w:
                continue
            for k in range(max(len(g), len(w))):
                if k >= len(g) or k >= len(w) or g[k] != w[k]:
                    have = f"{g[k]:032x}" if k < len(g) else "nothing"
                    expect = f"{w[k]:032x}" if k < len(w) else "nothing"
                    detail = diff_fields(g[k], w[k], False) if k < len(g) and k < len(w) else ""
                    self.error(f"run {run} column {number} channel {channel} return {k}: got "
                               f"{have}, expected {expect} {detail}")
                    break

    def prefix_match(self, got, want):
        got_by = group_by_channel(got)
        want_by = group_by_channel(want)
        return all(want_by.get(c, [])[:len(g)] == g for c, g in got_by.items())

    def check_full_counters(self, run, entry, cfg, counters, dropped, slots, shots, pre_slots,
                            column_cycles, delivered):
        if not counters:
            self.error(f"run {run}: counters were not read")
            return
        columns = entry["columns"]
        extra = entry["extra_counts"]
        kept = [n for n in range(len(columns)) if n not in dropped]
        ring_wait = counters["RING_WAIT"]

        # With room in the ring, a COLUMN beat 4,160 cycles after the previous one finds a buffer
        if ring_wait == 0:
            for number in range(1, len(column_cycles)):
                if (column_cycles[number] - column_cycles[number - 1] >= PROCESS_CYCLES
                        and number in dropped):
                    self.error(f"run {run}: column {number} dropped although its COLUMN beat "
                               f"came {column_cycles[number] - column_cycles[number - 1]} cycles "
                               f"after the previous one and the ring never filled")
        want = {
            "EVT_TAKEN": sum(columns[n]["taken"] for n in kept),
            "EVT_GATED": sum(columns[n]["gated"] for n in kept),
            "EVT_LOST": pre_slots + sum(slots[n] for n in dropped),
            "SHOTS": sum(shots[n] for n in kept),
            "COLUMNS": len(kept),
            "DROPPED": len(dropped),
            "POINTS": sum(len(columns[n]["points"]) for n in kept),
            "SAT_CHANNELS": sum(bin(columns[n]["saturated"]).count("1") for n in kept),
        }
        for name, value in extra.items():
            want[name] = want.get(name, 0) + value

        # The column opened by the last COLUMN beat is empty, and may itself be dropped
        open_may_drop = not (ring_wait == 0 and len(column_cycles) > 1 and
                             column_cycles[-1] - column_cycles[-2] >= PROCESS_CYCLES)
        if open_may_drop and counters["DROPPED"] == want["DROPPED"] + 1:
            want["DROPPED"] += 1
        want.update(entry["expect_counts"])
        for name, value in want.items():
            if counters[name] != value & MASK32:
                self.error(f"run {run}: {name} reads {counters[name]}, expected {value}")

        # Final register values
        logged = self.logged[run]
        irq = (1 if delivered else 0) | (2 if counters["DROPPED"] else 0)
        irq = entry["checks"].get("irq_status", irq)
        if logged.get("IRQ_STATUS") != irq:
            self.error(f"run {run}: IRQ_STATUS reads {logged.get('IRQ_STATUS')}, expected {irq}")
        level = int((logged.get("IRQ_STATUS", 0) & entry["irq_enable"]) != 0)
        if logged.get("IRQ") != level:
            self.error(f"run {run}: o_irq is {logged.get('IRQ')} with IRQ_STATUS "
                       f"{logged.get('IRQ_STATUS')} and IRQ_ENABLE {entry['irq_enable']}")
        if logged.get("STATUS") != 0:
            self.error(f"run {run}: STATUS reads {logged.get('STATUS')} after the run, expected 0")
        published = len(self.records.get(run, []))
        if logged.get("RING_WR") != published:
            self.error(f"run {run}: RING_WR reads {logged.get('RING_WR')}, {published} records "
                       f"were read")
        if logged.get("ERR_INDEX") != 0:
            self.error(f"run {run}: ERR_INDEX reads {logged.get('ERR_INDEX')}, expected 0")
        if entry["checks"].get("ring_wait") and ring_wait == 0:
            self.error(f"run {run}: RING_WAIT is 0 though the reader stalled the ring")
        if entry["checks"].get("min_dropped", 0) > counters["DROPPED"]:
            self.error(f"run {run}: {counters['DROPPED']} columns dropped, the case needs at least "
                       f"{entry['checks']['min_dropped']}")

    def check_cut_counters(self, run, entry, counters, total_slots, column_cycles, cut, delivered,
                           tail):
        if not counters:
            self.error(f"run {run}: counters were not read")
            return
        extra = entry["extra_counts"]
        events = counters["EVT_TAKEN"] + counters["EVT_GATED"] + counters["EVT_LOST"]
        want = total_slots + sum(extra.get(n, 0) for n in ("EVT_TAKEN", "EVT_GATED", "EVT_LOST"))
        if events != want:
            self.error(f"run {run}: EVT_TAKEN + EVT_GATED + EVT_LOST = {events}, but {want} events "
                       f"were played")
        if entry["mode"] == "stop":
            beats_before = sum(1 for c in column_cycles if c < cut)
            opened = counters["COLUMNS"] + counters["DROPPED"] - max(0, beats_before - 1)
            if opened not in (0, 1):
                self.error(f"run {run}: COLUMNS {counters['COLUMNS']} and DROPPED "
                           f"{counters['DROPPED']} do not fit {beats_before} COLUMN beats before "
                           f"the stop")
        logged = self.logged[run]
        if entry["mode"] == "error" and not logged.get("IRQ_STATUS", 0) & 4:
            self.error(f"run {run}: IRQ_STATUS reads {logged.get('IRQ_STATUS')} after a bus "
                       f"error, without ERROR")
        level = int((logged.get("IRQ_STATUS", 0) & entry["irq_enable"]) != 0)
        if logged.get("IRQ") != level:
            self.error(f"run {run}: o_irq is {logged.get('IRQ')} with IRQ_STATUS "
                       f"{logged.get('IRQ_STATUS')} and IRQ_ENABLE {entry['irq_enable']}")
        points = sum(len(p) for p in delivered.values()) + len(tail)
        if counters["POINTS"] < points:
            self.error(f"run {run}: POINTS {counters['POINTS']}, but {points} point records "
                       f"were published")

    def check_detection(self, run, entry, cfg, delivered, columns):
        truth = [[[detect_return(r) for r in channel] for channel in column]
                 for column in entry["truth"]]
        result = detect.score(cfg, {n: recs for n, recs in delivered.items()}, truth,
                              sigma=entry.get("sigma", 1.0))
        print(f"check: run {run} detection {detect.format_score(result)}", flush=True)
        self.target("detection rate", f"{result['detection_rate']:.4f} of {result['targets']}",
                    f"at least {detect.DETECTION_TARGET}",
                    result["detection_rate"] >= detect.DETECTION_TARGET)
        self.target("range within 1/4 bin", f"{result['within_share']:.4f}",
                    f"at least {detect.PRECISION_TARGET}",
                    result["within_share"] >= detect.PRECISION_TARGET)
        self.target("false returns", f"{result['false_share']:.4f} of channels",
                    f"at most {detect.FALSE_TARGET}", result["false_share"] <= detect.FALSE_TARGET)
        if result["missing_columns"]:
            self.error(f"run {run}: columns {result['missing_columns']} were not delivered")

    def check_find_peaks(self, run, cfg, beats):
        columns = lm.split_columns([(kind, data) for _, kind, data in beats])
        bad = 0
        for column in columns:
            result = lm.process_column(cfg, column)
            mismatches = detect.find_peaks_check(cfg, result)
            for mismatch in mismatches[:3]:
                self.error(f"run {run} column {column.number}: find_peaks disagrees: {mismatch}")
            bad += len(mismatches)
        print(f"check: run {run} find_peaks over {len(columns)} columns, {bad} mismatches",
              flush=True)

    def check_meet(self, run):
        """RING_RD written in the cycle of a publication: both must take effect."""
        responses = {int(w[8]): w for w in self.bursts if w[0] == "B" and int(w[1]) == run}
        probes = self.probes[run]

        # The publication's cycle after the response, from RING_WR read back to back
        low, high, count = None, None, 0
        for tag in sorted(t for t in probes if t.startswith("probe_") and "_" not in t[6:]):
            release = probes[f"{tag}_release"][0][0]
            burst = responses.get(release)
            if burst is None or int(burst[5]) != 0:
                self.error(f"run {run}: {tag}: no OKAY response in cycle {release}")
                continue
            records = int(burst[4]) // 2
            reads = probes[tag]
            first = reads[0][1]
            old = [c for c, v in reads if v == first]
            new = [c for c, v in reads if v != first]
            if not new or any(v not in (first, (first + records) & MASK32) for _, v in reads):
                self.error(f"run {run}: {tag}: RING_WR read {[v for _, v in reads]} around a "
                           f"response of {records} records")
                continue
            if max(old) > min(new):
                self.error(f"run {run}: {tag}: RING_WR moved back")
                continue
            low = max(low, max(old) - release) if low is not None else max(old) - release
            high = min(high, min(new) - 1 - release) if high is not None else \
                min(new) - 1 - release
            count += 1
        if low is None or low > high:
            self.error(f"run {run}: the probes place the publication nowhere ({low} to {high})")
            return
        if low != high:
            self.error(f"run {run}: {count} probes place the publication {low} to {high} cycles "
                       f"after the response, not in one cycle")
            return
        delay = low
        print(f"check: run {run}: {count} probes place the publication in the cycle {delay} "
              f"after the write response's handshake", flush=True)

        # Each write: RING_RD takes the written value and RING_WR moves over the burst
        met = 0
        for meet in self.meets[run]:
            burst = responses.get(meet["release"])
            if burst is None or int(burst[5]) != 0:
                self.error(f"run {run}: meet {meet['delay']}: no OKAY response in cycle "
                           f"{meet['release']}")
                continue
            records = int(burst[4]) // 2
            publication = meet["release"] + delay
            if meet["hs"] == publication:
                when = "the same cycle"
                met += 1
            else:
                apart = abs(meet["hs"] - publication)
                when = f"{apart} cycle{'s' if apart > 1 else ''} " + \
                    ("after" if meet["hs"] > publication else "before")
            print(f"check: run {run}: RING_RD write taken in cycle {meet['hs']}, publication of "
                  f"{records} records in cycle {publication}: {when}", flush=True)
            if meet["rd_after"] != meet["written"] & MASK32:
                self.error(f"run {run}: RING_RD reads {meet['rd_after']} after a write of "
                           f"{meet['written']} in {when} as a publication")
            if meet["wr_after"] != (meet["wr_before"] + records) & MASK32:
                self.error(f"run {run}: RING_WR reads {meet['wr_after']} after a publication of "
                           f"{records} records from {meet['wr_before']} in {when} as a RING_RD "
                           f"write")
        if not met:
            self.error(f"run {run}: no RING_RD write was taken in the cycle of a publication")

    def check_clear_time(self, run):
        """Clear pass length from its start to the last cycle that reads CLEARING."""
        probes = self.probes[run]
        for kind in ("enable", "reset"):
            tags = sorted(t for t in probes if t.startswith(f"clear_{kind}_")
                          and not t.endswith("_start"))
            if not tags:
                continue
            low, high = 0, None
            for tag in tags:
                start = probes[f"{tag}_start"][0][0]
                reads = probes[tag]
                busy = [c for c, v in reads if v & 2]
                idle = [c for c, v in reads if not v & 2]
                if not idle or (busy and max(busy) > min(idle)):
                    seen = [(c - start, (v >> 1) & 1) for c, v in reads][:8]
                    self.error(f"run {run}: {tag}: CLEARING read {seen}, not set and then clear")
                    continue
                low = max(low, max(busy) - start + 1 if busy else 0)
                high = min(high, min(idle) - start) if high is not None else min(idle) - start
            if high is None or low > high:
                self.error(f"run {run}: the clear passes after {kind} disagree ({low} to {high})")
                continue
            measured = f"{low} cycles" if low == high else f"{low} to {high} cycles"
            if high > CLEAR_CYCLES >= low:
                self.error(f"run {run}: clear pass after {kind} of {measured} cannot be judged "
                           f"against {CLEAR_CYCLES}")
            self.target(f"clear pass after {kind}",
                        f"{measured} from its first cycle to the last that reads CLEARING, over "
                        f"{len(tags)} passes read back to back", f"at most {CLEAR_CYCLES}",
                        high <= CLEAR_CYCLES)

    def check_races(self, run):
        # Counter latency: the first read distance that sees the four events
        reads = [r for r in self.races[run] if r["tag"].startswith("lost_")]
        clears = [r for r in self.races[run] if r["tag"].startswith("clear_")]
        logged = self.logged[run]
        if not reads or not clears:
            self.error(f"run {run}: race accesses missing")
            return
        seen = None
        for race in sorted(reads, key=lambda r: r["access"] - r["beat"]):
            distance = race["access"] - race["beat"]
            base = int(race["tag"].split("_")[1])
            if race["data"] not in (base, base + 4):
                self.error(f"run {run}: EVT_LOST read {race['data']} at distance {distance}, "
                           f"expected {base} or {base + 4}")
            if distance == 0 and race["data"] != base:
                self.error(f"run {run}: a read taken in the cycle of the beat saw its events")
            if race["data"] == base + 4 and seen is None:
                seen = distance
            if race["data"] == base and seen is not None:
                self.error(f"run {run}: EVT_LOST went back at distance {distance}")
        if seen is None:
            self.error(f"run {run}: no read saw the events")
            return
        print(f"check: run {run}: EVT_LOST shows an event {seen} cycles after its beat",
              flush=True)

        # CNT_CLEAR taken in cycle H clears at the end of H. An increment written at the end of H
        # too must leave 0; one written earlier is cleared, one written later stays.
        for race in clears:
            distance = race["access"] - race["beat"]
            value = logged.get(f"after_{race['tag']}")
            if value is None:
                self.error(f"run {run}: no read of EVT_LOST after {race['tag']}")
                continue
            want = 0 if distance >= seen - 1 else 4
            if value != want:
                self.error(f"run {run}: CNT_CLEAR taken {distance} cycles after the beat left "
                           f"EVT_LOST at {value}, expected {want}")

    def run(self):
        self.load()
        for run, entry in enumerate(self.expected["runs"]):
            self.check_run(run, entry)
        with open(self.dir / "targets.txt", "w") as handle:
            for line in self.targets:
                handle.write(line + "\n")
        if self.errors:
            print(f"CHECK FAIL {len(self.errors)} errors, first: {self.errors[0]}")
            return 1
        print("CHECK PASS")
        return 0


def detect_return(values):
    from dv.lhr.model.scenes import TrueReturn
    return TrueReturn(*values)


def group_by_channel(records):
    by = {}
    for rec in records:
        by.setdefault((rec >> 82) & 0xF, []).append(rec)
    return by


def diff_fields(got, want, column):
    decode = lm.decode_column if column else lm.decode_point
    g = decode(got)
    w = decode(want)
    return ", ".join(f"{k} {g[k]} not {w[k]}" for k in g if g[k] != w[k])


def main():
    parser = argparse.ArgumentParser(description="Check one Tychy-LHR top-level test.")
    parser.add_argument("case", help="case JSON")
    parser.add_argument("--dir", required=True, help="test build folder")
    args = parser.parse_args()
    if IMPORT_ERROR is not None:
        print(f"FAIL checker: cannot import {IMPORT_ERROR.name}: {IMPORT_ERROR}")
        print("CHECK FAIL 1 errors, first: checker")
        return 1

    # Report a checker that stops early as one more failed check
    checker = None
    try:
        case = json.loads(Path(args.case).read_text())
        checker = Checker(case, Path(args.dir))
        return checker.run()
    except Exception as error:
        print(f"FAIL checker: {type(error).__name__}: {error}")
        count = len(checker.errors) + 1 if checker else 1
        print(f"CHECK FAIL {count} errors, first: checker")
        return 1


if __name__ == "__main__":
    sys.exit(main())
